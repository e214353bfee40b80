`default_nettype none
`include "chv_osd_defs.vh"

module chv_osd_cs_sva (
    input wire clk,
    input wire rst_n,

    input wire                         elim_done,
    input wire [                  1:0] elim_outcome,
    input wire                         core_abort,
    input wire [`CHV_OSD_LAMBDA_W-1:0] job_lambda,
    input wire                         cs_done,
    input wire                         cs_rotate,
    input wire [     `CHV_OSD_C_W-1:0] cols_used,
    input wire [  `CHV_OSD_CAND_W-1:0] cand_count,
    input wire [`CHV_OSD_LAMBDA_W-1:0] order_used,
    input wire [  `CHV_OSD_COST_W-1:0] best_cost,
    input wire [  `CHV_OSD_CAND_W-1:0] best_candidate,
    input wire [  `CHV_OSD_COST_W-1:0] cost,
    input wire                         tree_valid,
    input wire                         generating
);

  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam LAMBDA_MAX = `CHV_OSD_LAMBDA_MAX;
  localparam COST_MAX = `CHV_OSD_C_MAX * `CHV_OSD_REL_MAX;

  // a search runs from a consistent elim_done to cs_done or an abort
  logic        running;
  int unsigned rotations;
  int unsigned issued;
  int unsigned evaluated;
  int unsigned lowest;
  int unsigned pairs;
  int unsigned order;
  int unsigned count;
  int unsigned cost_value;
  int unsigned best_value;

  // an abort in the cycle of elim_done starts no search
  always_ff @(posedge clk) begin
    if (!rst_n || core_abort) begin
      running <= 1'b0;
    end else if (elim_done) begin
      running <= (elim_outcome == `CHV_OSD_ELIM_CONSISTENT);
    end else if (cs_done) begin
      running <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || elim_done) begin
      rotations <= 0;
      issued <= 0;
      evaluated <= 0;
      lowest <= COST_MAX + 1;
    end else begin
      rotations <= rotations + cs_rotate;
      issued <= issued + generating;
      evaluated <= evaluated + tree_valid;
      if (tree_valid && cost_value < lowest) begin
        lowest <= cost_value;
      end
    end
  end

  assign order = int'(order_used);
  assign count = int'(cand_count);
  assign cost_value = int'(cost);
  assign best_value = int'(best_cost);
  assign pairs = order * (order - 1) / 2;

  // starts and ends
  done_only_when_running :
  assert property (@(posedge clk) disable iff (!rst_n) cs_done |-> running);

  no_done_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) core_abort |=> !cs_done);

  rotate_only_when_running :
  assert property (@(posedge clk) disable iff (!rst_n) cs_rotate |-> running);

  one_turn_of_the_array :
  assert property (@(posedge clk) disable iff (!rst_n) cs_done |-> rotations == C_MAX);

  // candidates
  order_within_lambda :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_done |-> order_used <= job_lambda && order_used <= LAMBDA_MAX && order <= int'(cols_used));

  candidate_count :
  assert property (@(posedge clk) disable iff (!rst_n) cs_done |-> count == 1 + order + pairs);

  every_candidate_evaluated :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_done |-> issued == count && evaluated == count);

  best_candidate_issued :
  assert property (@(posedge clk) disable iff (!rst_n) cs_done |-> best_candidate < cand_count);

  // candidates term of the cycle bound, from the cycle after elim_done through cs_done
  int unsigned search_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || elim_done) begin
      search_cycles <= 0;
    end else if (running) begin
      search_cycles <= search_cycles + 1;
    end
  end

  candidates_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_done |-> search_cycles + 1 <= C_MAX + count + `CHV_OSD_BOUND_CANDIDATES);

  // K is known only at the end, so its largest value is allowed ahead to catch a hang
  candidates_in_progress :
  assert property (@(posedge clk) disable iff (!rst_n) running |->
      search_cycles + 1 <= C_MAX + 1 + LAMBDA_MAX + LAMBDA_MAX * (LAMBDA_MAX - 1) / 2 +
      `CHV_OSD_BOUND_CANDIDATES);

  // costs
  cost_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) tree_valid |-> cost <= COST_MAX);

  best_never_above_evaluated :
  assert property (@(posedge clk) disable iff (!rst_n) tree_valid |=> best_cost <= $past(cost));

  best_is_lowest :
  assert property (@(posedge clk) disable iff (!rst_n) cs_done |-> best_value == lowest);

endmodule

`default_nettype wire
