# path groups reported after synthesis, each as {name from through to}
# a pattern names cells, or a port after port:
set timing_paths {
  {pivot_search {u_elim.array_reg* u_elim.row_pivot_reg* u_elim.rows_used_reg*} {} {u_elim.group_hit_reg* u_elim.group_any_reg*}}
  {pivot_broadcast {u_elim.group_hit_reg* u_elim.group_any_reg*} {} {u_elim.*}}
  {residual_read {u_select.residual_reg*} {} {u_elim.* u_out.* u_cs.*}}
  {residual_toggle {u_select.*} {} {u_select.residual_reg* u_select.res_group_reg*}}
  {histogram_prefix {u_intake.hist_reg* u_select.prefix_* u_select.group_*} {} {u_select.*}}
  {cost_tree {u_cs.*} {} {u_cs.*}}
  {counters {} {} {u_regs.cnt_*}}
  {table_write {port:s_axi_aw* port:s_axi_w* u_table.wr_*} {} {u_table.*}}
  {column_read_request {u_select.* u_elim.* u_out.*} {} {u_table.*}}
  {column_read_data {u_table.*} {} {u_select.* u_elim.* u_out.*}}
  {reset {port:rst_n} {} {}}
  {inputs {port:s_*} {} {}}
  {outputs {} {} {port:s_* port:m_* port:irq}}
}
