`default_nettype none
`include "chv_osd_defs.vh"

module chv_osd_regs_sva (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s_axil_awvalid,
    input wire                         s_axil_awready,
    input wire                         s_axil_wvalid,
    input wire                         s_axil_wready,
    input wire [                  1:0] s_axil_bresp,
    input wire                         s_axil_bvalid,
    input wire                         s_axil_bready,
    input wire                         s_axil_arvalid,
    input wire                         s_axil_arready,
    input wire [                 31:0] s_axil_rdata,
    input wire [                  1:0] s_axil_rresp,
    input wire                         s_axil_rvalid,
    input wire                         s_axil_rready,
    input wire [                  1:0] axil_state,
    input wire                         ar_have,
    input wire                         aw_have,
    input wire                         w_have,
    input wire                         commit_req,
    input wire                         abort_req,
    input wire                         abort_taken,
    input wire                         abort_took,
    input wire                         cnt_clear,
    input wire                         first_beat,
    input wire                         drained,
    input wire                         result_done,
    input wire [`CHV_OSD_STATUS_W-1:0] result_status,
    input wire                         commit_done,
    input wire                         commit_refused,
    input wire [   `CHV_OSD_IRQ_W-1:0] irq_status,
    input wire [   `CHV_OSD_IRQ_W-1:0] irq_enable,
    input wire                         irq,
    input wire [                 31:0] cnt_jobs_in,
    input wire [                 31:0] cnt_jobs_out,
    input wire [                 31:0] cnt_drained,
    input wire [                 31:0] cnt_failed
);

  localparam [1:0] AXIL_IDLE = 2'd0;
  localparam [1:0] AXIL_READ = 2'd1;
  localparam [1:0] AXIL_WRITE = 2'd2;

  wire  result_failed = result_done && (result_status != `CHV_OSD_ST_SUCCESS);

  // look-back checks start two edges after reset, the checker has no reset
  logic reset_released = 1'b0;
  logic reset_settled = 1'b0;
  logic reset_edge = 1'b0;

  always @(posedge clk) begin
    reset_released <= rst_n;
    reset_settled <= reset_released && rst_n;
    reset_edge <= !rst_n;
  end

  // quiet in reset and cycle 0
  quiet_after_reset :
  assert property (@(posedge clk) reset_edge |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !irq);

  // responses
  bvalid_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  rvalid_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  one_response_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_rvalid && s_axil_bvalid));

  one_address_each :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_axil_arready && ar_have) && !(s_axil_awready && aw_have) && !(s_axil_wready && w_have));

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_awvalid && s_axil_awready |=> aw_have);

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_wvalid && s_axil_wready |=> w_have);

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_arvalid && s_axil_arready |=> ar_have);

  // one transaction at a time, the read first
  read_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      axil_state == AXIL_IDLE && ar_have |=> axil_state == AXIL_READ);

  write_when_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      axil_state == AXIL_WRITE |-> aw_have && w_have);

  bvalid_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      axil_state == AXIL_WRITE |=> s_axil_bvalid && !aw_have && !w_have);

  rvalid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      axil_state == AXIL_READ |=> s_axil_rvalid && !ar_have);

  no_response_without_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !s_axil_bvalid && axil_state != AXIL_WRITE |=> !s_axil_bvalid);

  // request pulses
  requests_in_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req || abort_req || cnt_clear |-> axil_state == AXIL_WRITE);

  abort_taken_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) abort_taken |-> abort_req);

  abort_outcome_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      abort_req |=> abort_took == $past(
      abort_taken
  ));

  // interrupt
  irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) irq == $past(
      |(irq_status & irq_enable)
  ));

  done_sets_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      result_done |=> irq_status[`CHV_OSD_IRQ_DONE]);

  error_sets_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      result_failed |=> irq_status[`CHV_OSD_IRQ_ERROR]);

  commit_sets_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      commit_done |=> irq_status[`CHV_OSD_IRQ_COMMIT]);

  refused_sets_bit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      commit_refused |=> irq_status[`CHV_OSD_IRQ_REFUSED]);

  // counters, a clear wins
  counters_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      cnt_clear |=> cnt_jobs_in == 0 && cnt_jobs_out == 0 && cnt_drained == 0 && cnt_failed == 0);

  jobs_in_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !cnt_clear |=> cnt_jobs_in == $past(
      cnt_jobs_in
  ) + 32'($past(
      first_beat
  )));

  jobs_out_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !cnt_clear |=> cnt_jobs_out == $past(
      cnt_jobs_out
  ) + 32'($past(
      result_done
  )));

  drained_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !cnt_clear |=> cnt_drained == $past(
      cnt_drained
  ) + 32'($past(
      drained
  )));

  failed_counts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !cnt_clear |=> cnt_failed == $past(
      cnt_failed
  ) + 32'($past(
      result_failed
  )));

  read_and_write_waiting_cover :
  cover property (@(posedge clk) disable iff (!rst_n)
      axil_state == AXIL_IDLE && ar_have && aw_have && w_have);

  clear_meets_count_cover :
  cover property (@(posedge clk) disable iff (!rst_n) cnt_clear && (first_beat || result_done));

endmodule

`default_nettype wire
