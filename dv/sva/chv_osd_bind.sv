bind chv_osd_elim chv_osd_elim_sva u_elim_sva (.*);
bind chv_osd_cs chv_osd_cs_sva u_cs_sva (.*);
