+incdir+rtl
+define+CHV_WIN_SMALL
rtl/chv_ram_1p.v
rtl/chv_ram_2p.v
rtl/chv_axil_slave.v
rtl/chv_win_regs.v
rtl/chv_win_intake.v
rtl/chv_win_seq.v
rtl/chv_win_submit.v
rtl/chv_win_build.v
rtl/chv_win_scatter.v
rtl/chv_win_commit.v
rtl/chv_win_top.v
