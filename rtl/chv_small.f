+incdir+rtl
+define+CHV_SMALL
rtl/chv_ram_1p.v
rtl/chv_ram_2p.v
rtl/chv_osc_merge.v
rtl/chv_osc.v
rtl/chv_axil_slave.v
rtl/chv_regs_q.v
rtl/chv_code_check.v
rtl/chv_code.v
rtl/chv_cnu.v
rtl/chv_vnu_xbar.v
rtl/chv_vnu_bank.v
rtl/chv_vnu.v
rtl/chv_synd_intake.v
rtl/chv_synd_gather.v
rtl/chv_synd_parity.v
rtl/chv_synd_format.v
rtl/chv_synd.v
rtl/chv_bt_pipe.v
rtl/chv_bt_snap.v
rtl/chv_bt_search.v
rtl/chv_bt_decide.v
rtl/chv_bt.v
rtl/chv_top.v
