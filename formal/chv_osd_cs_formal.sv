`include "chv_osd_formal_defs.vh"
`default_nettype none

module chv_osd_cs_formal (
    input logic clk,
    input logic rst_n,

    input logic                                     elim_done,
    input logic [                              1:0] elim_outcome,
    input logic                                     core_abort,
    input logic [            `CHV_OSD_LAMBDA_W-1:0] job_lambda,
    input logic [                 `CHV_OSD_C_W-1:0] cols_used,
    input logic [               `CHV_OSD_R_MAX-1:0] col_bits,
    input logic                                     col_pivot,
    input logic [               `CHV_OSD_R_MAX-1:0] aug_bits,
    input logic [               `CHV_OSD_R_MAX-1:0] row_pivot,
    input logic [`CHV_OSD_R_MAX*`CHV_OSD_REL_W-1:0] row_rel,
    input logic [               `CHV_OSD_REL_W-1:0] list_b_rel
);

  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam C_W = `CHV_OSD_C_W;
  localparam COL_W = `CHV_OSD_COL_W;
  localparam LAMBDA_W = `CHV_OSD_LAMBDA_W;
  localparam LEVELS = `CHV_OSD_TREE_LEVELS;
  localparam COUNT_W = 8;

  logic                           cs_done;
  logic                           cs_rotate;
  logic [     `CHV_OSD_COL_W-1:0] list_b_index;
  logic [    `CHV_OSD_CAND_W-1:0] best_candidate;
  logic [    `CHV_OSD_COST_W-1:0] best_cost;
  logic [    `CHV_OSD_CAND_W-1:0] cand_count;
  logic [          LAMBDA_W-1:0] order_used;
  logic [     `CHV_OSD_R_MAX-1:0] best_rows;
  logic [                    1:0] best_flip_valid;
  logic [   2*`CHV_OSD_COL_W-1:0] best_flip_index;

  chv_osd_cs dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .elim_done      (elim_done),
      .elim_outcome   (elim_outcome),
      .core_abort     (core_abort),
      .job_lambda     (job_lambda),
      .cs_done        (cs_done),
      .cols_used      (cols_used),
      .col_bits       (col_bits),
      .col_pivot      (col_pivot),
      .aug_bits       (aug_bits),
      .row_pivot      (row_pivot),
      .row_rel        (row_rel),
      .cs_rotate      (cs_rotate),
      .list_b_index   (list_b_index),
      .list_b_rel     (list_b_rel),
      .best_candidate (best_candidate),
      .best_cost      (best_cost),
      .cand_count     (cand_count),
      .order_used     (order_used),
      .best_rows      (best_rows),
      .best_flip_valid(best_flip_valid),
      .best_flip_index(best_flip_index)
  );

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // job in the unit, from a consistent elim_done to cs_done or an abort
  logic                busy;
  logic [LAMBDA_W-1:0] held_lambda;
  logic [     C_W-1:0] held_cols;

  wire                 start = elim_done && elim_outcome == `CHV_OSD_ELIM_CONSISTENT && !core_abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (start) begin
      busy        <= 1'b1;
      held_lambda <= job_lambda;
      held_cols   <= cols_used;
    end else if (cs_done || core_abort) begin
      busy <= 1'b0;
    end
  end

  // elim and the settings
  reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  elim_done_when_idle :
  assume property (@(posedge clk) !elim_done || (!busy && elim_outcome != 2'd3));

  settings_in_range :
  assume property (@(posedge clk) job_lambda <= `CHV_OSD_LAMBDA_MAX && cols_used <= C_MAX);

  settings_held :
  assume property (@(posedge clk) !busy || (job_lambda == held_lambda && cols_used == held_cols));

  // order L counted from the capture pulses, K = 1 + L + L(L-1)/2
  logic [    C_W:0] capture_count;
  logic [LAMBDA_W-1:0] order;
  logic [COL_W-1:0] position;
  logic             capture_over;

  wire              capturing = busy && !capture_over;
  wire              take = capturing && ({1'b0, position} < held_cols) && !col_pivot &&
      (order < held_lambda);
  wire [LAMBDA_W-1:0] order_next = order + {{(LAMBDA_W - 1) {1'b0}}, take};
  wire [COUNT_W-1:0] candidates = COUNT_W'(1) + COUNT_W'(order) +
      COUNT_W'((order * (order - 1'b1)) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      capture_count <= '0;
      order <= '0;
      position <= cols_used[COL_W-1:0];
      capture_over <= 1'b0;
    end else if (capturing) begin
      capture_count <= capture_count + 1'b1;
      order <= order_next;
      position <= position + 1'b1;
      capture_over <= (capture_count == C_MAX - 1);
    end
  end

  // cycles since the start against C_MAX + K + 16
  logic [COUNT_W-1:0] elapsed;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      elapsed <= '0;
    end else if (busy && elapsed != '1) begin
      elapsed <= elapsed + 1'b1;
    end
  end

  logic checking;

  assign checking = !first_cycle && rst_n;

  // bound
  within_bound :
  assert property (@(posedge clk) !checking || !busy || !capture_over ||
      elapsed + 8'd1 <= COUNT_W'(C_MAX) + candidates + COUNT_W'(`CHV_OSD_BOUND_CANDIDATES));

  capture_within_bound :
  assert property (@(posedge clk) !checking || !busy || capture_over || elapsed < C_MAX);

  order_counted :
  assert property (@(posedge clk) !checking || !cs_done || (order_used == order &&
      cand_count == candidates));

  // unit progress against the harness counts
  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_CAPTURE = 3'd1;
  localparam [2:0] CS_GENERATE = 3'd2;
  localparam [2:0] CS_DRAIN = 3'd3;
  localparam [2:0] CS_SOLVE = 3'd4;

  wire [2:0] state = dut.state_reg;
  wire [1:0] kind = dut.kind_reg;
  wire [COUNT_W-1:0] first = COUNT_W'(dut.first_reg);
  wire [COUNT_W-1:0] second = COUNT_W'(dut.second_reg);
  wire [COUNT_W-1:0] number = COUNT_W'(dut.number_reg);
  wire [COUNT_W-1:0] held = COUNT_W'(order);
  wire [COUNT_W-1:0] pair_base = COUNT_W'(1) + held + first * (held - 8'd1) -
      ((first * (first - 8'd1)) >> 1);
  wire [COUNT_W-1:0] drained = elapsed - COUNT_W'(C_MAX) - candidates;
  wire [LEVELS:0] valid = dut.valid_reg;

  unit_busy :
  assert property (@(posedge clk) !checking || (busy ? (state != CS_IDLE) != cs_done :
      (state == CS_IDLE && !cs_done && valid == '0)) && state <= CS_SOLVE);

  order_within_limits :
  assert property (@(posedge clk) !checking || !busy || (order <= held_lambda &&
      COUNT_W'(order) <= COUNT_W'(capture_count) && capture_count <= C_MAX &&
      dut.held_reg == order));

  capture_progress :
  assert property (@(posedge clk) !checking || !busy || state != CS_CAPTURE || (
      !capture_over && elapsed == COUNT_W'(capture_count) &&
      dut.rotations_reg == capture_count[C_W-1:0] && dut.position_reg == position));

  generate_progress :
  assert property (@(posedge clk) !checking || !busy || state != CS_GENERATE || (
      capture_over && elapsed == COUNT_W'(C_MAX) + number && number < candidates &&
      COUNT_W'(dut.count_reg) == number &&
      (kind == 2'd0 ? number == '0 : kind == 2'd1 ? (first < held && number == 8'd1 + first) :
      kind == 2'd2 && first < second && second < held &&
      number == pair_base + second - first - 8'd1)));

  drain_progress :
  assert property (@(posedge clk) !checking || !busy || state != CS_DRAIN || (
      capture_over && elapsed >= COUNT_W'(C_MAX) + candidates && drained <= LEVELS + 1 &&
      COUNT_W'(dut.count_reg) == candidates &&
      (valid & ~({(LEVELS + 1) {1'b1}} << drained)) == '0));

  solve_progress :
  assert property (@(posedge clk) !checking || !busy || state != CS_SOLVE || (
      capture_over && valid == '0 && COUNT_W'(dut.count_reg) == candidates &&
      elapsed <= COUNT_W'(C_MAX) + candidates + COUNT_W'(LEVELS + 2)));

  done_progress :
  assert property (@(posedge clk) !checking || !busy || !cs_done || (
      capture_over && valid == '0 && COUNT_W'(dut.count_reg) == candidates &&
      elapsed <= COUNT_W'(C_MAX) + candidates + COUNT_W'(LEVELS + 3)));

  // reachability
  pairs_done_cover :
  cover property (@(posedge clk) checking && cs_done && order == 5'd3);

  no_free_column_cover :
  cover property (@(posedge clk) checking && cs_done && order == '0 && held_cols != '0);

  abort_in_generate_cover :
  cover property (@(posedge clk) checking && core_abort && state == CS_GENERATE);

endmodule

`default_nettype wire
