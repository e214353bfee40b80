# path groups reported after synthesis, each as {name from through to}
# a pattern names cells, or a port after port:
set timing_paths {
  {posterior_loop {u_cnu.wb_*} {} {u_vnu.sc_q_reg*}}
  {posterior_write {u_cnu.wb_*} {} {u_vnu.g_bank*}}
  {q_from_wb {u_vnu.wb_q_reg*} {} {u_vnu.sc_q_reg*}}
  {r_old {u_cnu.rd_cs_reg*} {} {u_vnu.sc_q_reg*}}
  {check_state_read {u_cnu.u_state_ram.*} {} {u_cnu.*}}
  {check_scan {u_vnu.sc_q_reg*} {} {u_cnu.wb_*}}
  {pending_stall {u_vnu.g_bank*} {} {u_code.* u_cnu.* u_synd.* u_bt.*}}
  {row_decode {u_code.u_table.* u_code.u_flags.*} {} {u_cnu.rd_* u_vnu.rd_* u_synd.u_parity.rd_*}}
  {syndrome_gather {u_code.u_table.*} {} {u_synd.u_parity.rd_synd_reg*}}
  {check_pass {u_code.u_table.* u_code.u_flags.*} {} {u_code.u_check.*}}
  {check_pass_stages {u_code.u_check.*} {} {u_code.u_check.*}}
  {syndrome_buffer {u_synd.u_intake.synd_buf*} {} {u_synd.u_parity.rd_synd_reg*}}
  {snapshot_restore {u_bt.u_snap.*} {} {u_cnu.* u_vnu.*}}
  {snapshot_capture {u_cnu.wb_* u_vnu.wb_*} {} {u_bt.u_snap.*}}
  {forcing {u_bt.cand_reg* u_bt.force_prior_reg* u_bt.u_pipe.*} {} {u_vnu.sc_q_reg*}}
  {queue_to_q {u_regs_q.*} {} {u_vnu.sc_q_reg*}}
  {oscillation_in {u_vnu.* u_bt.*} {} {u_osc.*}}
  {oscillation_sort {u_osc.*} {} {u_osc.*}}
  {oscillation_out {u_osc.*} {} {u_bt.*}}
  {reset {port:rst_n} {} {}}
  {inputs {port:s_*} {} {}}
  {outputs {} {} {port:s_* port:m_* port:irq}}
}
