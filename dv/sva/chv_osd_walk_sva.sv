`default_nettype none
`include "chv_osd_defs.vh"

module chv_osd_walk_sva (
    input wire clk,
    input wire rst_n,

    input wire       flush,
    input wire       idle,
    input wire [1:0] span_count_reg,
    input wire       ptr_wait_reg,
    input wire       held_valid_reg
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // span fifo
  span_fifo_bounded :
  assert property (span_count_reg + ptr_wait_reg <= 2'd2);

  // flush
  empty_after_flush :
  assert property (flush |=> idle && !held_valid_reg);

endmodule

`default_nettype wire
