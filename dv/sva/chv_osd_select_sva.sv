`default_nettype none
`include "chv_osd_defs.vh"

module chv_osd_select_sva (
    input wire clk,
    input wire rst_n,

    input wire                        job_ready,
    input wire                        job_rejected,
    input wire [`CHV_OSD_LIMIT_W-1:0] job_col_limit,
    input wire [    `CHV_OSD_N_W-1:0] code_n,
    input wire                        clear_done,
    input wire                        abort_req,
    input wire                        result_done,
    input wire                        job_take,
    input wire                        reject_start,
    input wire                        build_start,
    input wire                        core_busy,
    input wire                        core_abort,
    input wire                        live_reg,
    input wire                        sel_hard_rd_en,
    input wire                        soft_rd_en,
    input wire                        sel_ptr_rd_en,
    input wire                        sel_chk_rd_en,
    input wire [    `CHV_OSD_C_W-1:0] list_count,
    input wire [ `CHV_OSD_HIST_W-1:0] eligible_count,
    input wire [                 3:0] res_toggle_valid,
    input wire [                 3:0] tog_valid,
    input wire [                 1:0] index_count_reg,
    input wire                        walk_idle,
    input wire [                 2:0] state_reg
);

  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam [2:0] SEL_IDLE = 3'd0;
  localparam [2:0] SEL_WALK = 3'd1;
  localparam [2:0] SEL_HOLD = 3'd4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // job held by the core, from its take to its last result beat
  logic owned;
  logic built;
  logic rejected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned    <= 1'b0;
      built    <= 1'b0;
      rejected <= 1'b0;
    end else begin
      if (job_take) begin
        owned    <= 1'b1;
        built    <= 1'b0;
        rejected <= job_rejected;
      end else if (result_done) begin
        owned <= 1'b0;
      end
      if (build_start) begin
        built <= 1'b1;
      end
    end
  end

  // take
  take_when_ready_and_idle :
  assert property (job_take |-> job_ready && !core_busy && clear_done && !owned);

  take_not_missed :
  assert property (!core_busy && clear_done && job_ready |-> job_take);

  code_of_taken_job :
  assert property (job_take && !job_rejected |-> code_n != '0 && int'(code_n) <= `CHV_OSD_N_MAX);

  reject_with_take :
  assert property (reject_start == (job_take && job_rejected));

  busy_while_owned :
  assert property (core_busy == owned);

  result_for_owned_job :
  assert property (result_done |-> owned);

  // abort decision
  abort_needs_request :
  assert property (core_abort |-> abort_req);

  abort_only_before_header :
  assert property (core_abort |-> (owned && live_reg) || (job_take && !job_rejected));

  abort_never_on_rejected :
  assert property (owned && rejected |-> !core_abort);

  no_walk_after_abort :
  assert property (core_abort |=> state_reg == SEL_HOLD);

  // list
  one_build_per_job :
  assert property (build_start |-> owned && !built && !rejected);

  list_within_limit :
  assert property (build_start |-> int'(list_count) <= int'(job_col_limit) && int'(list_count) <= C_MAX);

  build_not_on_abort :
  assert property (build_start |-> !core_abort);

  list_held_until_result :
  assert property (owned && built && !job_take |-> $stable(list_count));

  list_within_eligible :
  assert property (build_start |-> int'(list_count) <= int'(eligible_count));

  // walk fifos and toggles
  index_fifo_bounded :
  assert property (index_count_reg <= 2'd2);

  reads_only_in_walk :
  assert property (sel_hard_rd_en || sel_ptr_rd_en || sel_chk_rd_en |-> state_reg == SEL_WALK);

  walk_empty_outside_walk :
  assert property (state_reg != SEL_WALK |-> index_count_reg == 2'd0 && walk_idle);

  one_toggle_source :
  assert property (!(|tog_valid && |res_toggle_valid));

  soft_reads_after_walk :
  assert property (soft_rd_en |-> state_reg != SEL_WALK && state_reg != SEL_IDLE);

endmodule

`default_nettype wire
