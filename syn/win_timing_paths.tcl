# path groups reported after synthesis, each as {name from through to}
# a pattern names cells, or a port after port:
set timing_paths {
  {bit_walk {u_scatter.hold_reg* u_scatter.hold_beat_reg*} {} {u_map.* u_scatter.hold_reg* u_scatter.lookup_* u_scatter.tready_reg*}}
  {map_decode {u_map.*} {} {u_scatter.update_* u_scatter.boundary_* u_regs.fault_*}}
  {result_ready {u_scatter.hold_reg* u_scatter.tready_reg*} {} {port:s_axis_res_tready}}
  {result_header {port:s_axis_res_*} {} {u_scatter.*}}
  {start_settings {u_regs.cfg_* u_regs.map_loaded_reg} {} {u_regs.*}}
  {register_read {u_regs.*} {} {u_regs.u_axil.rdata_reg* u_regs.u_axil.rresp_reg*}}
  {frame_read {u_commit.*} {} {u_regs.u_axil.rdata_reg*}}
  {window_form {u_seq.t0_reg* u_intake.*} {} {u_seq.*}}
  {result_timer {u_seq.timer_reg*} {} {u_seq.*}}
  {job_match {u_seq.* port:s_axis_res_*} {} {u_scatter.* u_seq.* u_build.*}}
  {ring_read {u_ring.*} {} {u_build.*}}
  {syndrome_pack {u_build.*} {} {u_build.*}}
  {frame_apply {u_commit.* u_build.*} {} {u_commit.*}}
  {counters {} {} {u_regs.cnt_*}}
  {reset {port:rst_n} {} {}}
  {inputs {port:s_*} {} {}}
  {outputs {} {} {port:s_* port:m_* port:irq}}
}
