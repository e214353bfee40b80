bind chv_osd_elim chv_osd_elim_sva u_elim_sva (.*);
bind chv_osd_cs chv_osd_cs_sva u_cs_sva (.*);
bind chv_osd_intake chv_osd_intake_sva u_intake_sva (.*);
bind chv_osd_select chv_osd_select_sva u_select_sva (.*);
bind chv_osd_out chv_osd_out_sva u_out_sva (.*);
