dv/sva/chv_axil_slave_sva.sv
dv/sva/chv_win_regs_sva.sv
dv/sva/chv_win_intake_sva.sv
dv/sva/chv_win_seq_sva.sv
dv/sva/chv_win_submit_sva.sv
dv/sva/chv_win_build_sva.sv
dv/sva/chv_win_scatter_sva.sv
dv/sva/chv_win_commit_sva.sv
dv/sva/chv_win_top_sva.sv
dv/sva/chv_win_bind.sv
