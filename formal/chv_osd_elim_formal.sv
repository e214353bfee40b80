`include "chv_osd_formal_defs.vh"
`default_nettype none

module chv_osd_elim_formal (
    input logic clk,
    input logic rst_n,

    input logic                      build_start,
    input logic                      core_abort,
    input logic [  `CHV_OSD_C_W-1:0] list_count,
    input logic [`CHV_OSD_M_MAX-1:0] residual,
    input logic [`CHV_OSD_VAR_W-1:0] list_a_var,
    input logic [`CHV_OSD_REL_W-1:0] list_a_rel,
    input logic [              15:0] ptr_rd_start,
    input logic [              15:0] ptr_rd_end,
    input logic [              63:0] chk_rd_data,
    input logic                      cs_rotate,
    input logic                      final_rotate
);

  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam C_W = `CHV_OSD_C_W;
  localparam SLACK_W = 8;
  localparam signed [SLACK_W-1:0] SLACK_MAX = 63;

  logic                                     clear_done;
  logic                                     elim_done;
  logic [                              1:0] elim_outcome;
  logic [                `CHV_OSD_COL_W-1:0] list_a_index;
  logic                                     elim_ptr_rd_en;
  logic [                `CHV_OSD_VAR_W-1:0] elim_ptr_rd_col;
  logic                                     elim_chk_rd_en;
  logic [           `CHV_OSD_CHK_WORD_W-1:0] elim_chk_rd_word;
  logic [                           C_W-1:0] cols_used;
  logic [                  `CHV_OSD_R_W-1:0] rows_used;
  logic [                           C_W-1:0] rank;
  logic [                `CHV_OSD_R_MAX-1:0] col_bits;
  logic                                     col_pivot;
  logic [                `CHV_OSD_R_MAX-1:0] aug_bits;
  logic [                `CHV_OSD_R_MAX-1:0] row_pivot;
  logic [`CHV_OSD_R_MAX*`CHV_OSD_REL_W-1:0] row_rel;

  chv_osd_elim dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .build_start     (build_start),
      .core_abort      (core_abort),
      .clear_done      (clear_done),
      .elim_done       (elim_done),
      .elim_outcome    (elim_outcome),
      .list_count      (list_count),
      .residual        (residual),
      .list_a_index    (list_a_index),
      .list_a_var      (list_a_var),
      .list_a_rel      (list_a_rel),
      .elim_ptr_rd_en  (elim_ptr_rd_en),
      .elim_ptr_rd_col (elim_ptr_rd_col),
      .elim_chk_rd_en  (elim_chk_rd_en),
      .elim_chk_rd_word(elim_chk_rd_word),
      .ptr_rd_start    (ptr_rd_start),
      .ptr_rd_end      (ptr_rd_end),
      .chk_rd_data     (chk_rd_data),
      .cols_used       (cols_used),
      .rows_used       (rows_used),
      .rank            (rank),
      .col_bits        (col_bits),
      .col_pivot       (col_pivot),
      .aug_bits        (aug_bits),
      .row_pivot       (row_pivot),
      .row_rel         (row_rel),
      .cs_rotate       (cs_rotate),
      .final_rotate    (final_rotate)
  );

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  // job in the unit, from build_start to elim_done or an abort
  logic           busy;
  logic [C_W-1:0] held_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (build_start) begin
      busy       <= 1'b1;
      held_count <= list_count;
    end else if (elim_done || core_abort) begin
      busy <= 1'b0;
    end
  end

  // select and the rotations of cs and out
  reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  build_when_idle :
  assume property (@(posedge clk) !build_start || (clear_done && !busy && !elim_done &&
      !core_abort));

  list_within_limit :
  assume property (@(posedge clk) list_count <= C_MAX);

  list_held :
  assume property (@(posedge clk) !busy || list_count == held_count);

  rotate_when_idle :
  assume property (@(posedge clk) !(cs_rotate || final_rotate) || (!busy && !build_start &&
      !(cs_rotate && final_rotate)));

  // a committed table has ascending pointers and columns of at most COL_WEIGHT_MAX edges
  logic [15:0] weight;
  logic [15:0] first_word;
  logic [15:0] last_word;
  logic [ 7:0] words;
  logic        ptr_arrival;

  assign weight = ptr_rd_end - ptr_rd_start;
  assign first_word = ptr_rd_start >> 2;
  assign last_word = (ptr_rd_end - 16'd1) >> 2;
  assign words = (weight == 16'd0) ? 8'd0 : 8'(last_word - first_word + 16'd1);

  always_ff @(posedge clk) begin
    ptr_arrival <= rst_n && elim_ptr_rd_en;
  end

  pointers_ordered :
  assume property (@(posedge clk) !ptr_arrival || (ptr_rd_start <= ptr_rd_end &&
      ptr_rd_end <= `CHV_OSD_E_MAX && weight <= `CHV_OSD_COL_WEIGHT_MAX));

  // cycles left of the bound: 12 at the start, less one a cycle, plus each visited column's
  // 2*w_j + W_j + 2, COL_WEIGHT_MAX at an overflow and 2*C_u + 6 when the elimination starts
  localparam [3:0] ELIM_IDLE = 4'd1;
  localparam [3:0] ELIM_BUILD = 4'd2;
  localparam [3:0] ELIM_ROLLBACK = 4'd3;
  localparam [3:0] ELIM_COVER = 4'd4;
  localparam [3:0] ELIM_SEARCH = 4'd5;
  localparam [3:0] ELIM_APPLY = 4'd6;
  localparam [3:0] ELIM_CONSIST = 4'd7;

  wire [3:0] state = dut.state_reg;
  wire overflow = dut.overflow;
  wire elim_start = (state == ELIM_COVER) && (dut.state_next == ELIM_SEARCH ||
      dut.state_next == ELIM_CONSIST) && !core_abort;

  logic signed [SLACK_W-1:0] slack;
  logic signed [SLACK_W-1:0] slack_sum;
  logic signed [SLACK_W-1:0] slack_now;

  // clamped to keep the count from wrapping, which only lowers it
  assign slack_now = (slack_sum > SLACK_MAX) ? SLACK_MAX : slack_sum;
  assign slack_sum = slack - SLACK_W'(1) +
      (ptr_arrival ? SLACK_W'(2 * weight + 16'(words) + 16'd2) : SLACK_W'(0)) +
      (overflow ? SLACK_W'(`CHV_OSD_COL_WEIGHT_MAX) : SLACK_W'(0)) +
      (elim_start ? SLACK_W'(2 * cols_used + 6) : SLACK_W'(0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slack <= '0;
    end else if (build_start) begin
      slack <= SLACK_W'(12);
    end else if (busy) begin
      slack <= slack_now;
    end
  end

  logic checking;

  assign checking = !first_cycle && rst_n;

  // column progress
  localparam [1:0] BLD_PTR = 2'd0;
  localparam [1:0] BLD_FETCH = 2'd1;
  localparam [1:0] BLD_B0 = 2'd2;
  localparam [1:0] BLD_B1 = 2'd3;

  logic [4:0] col_weight;
  logic [4:0] checks_done;

  always_ff @(posedge clk) begin
    if (ptr_arrival) begin
      col_weight <= 5'(weight);
    end
    if (state == ELIM_BUILD && dut.build_step_reg == BLD_PTR) begin
      checks_done <= '0;
    end else if (dut.check_step) begin
      checks_done <= checks_done + 1'b1;
    end
  end

  wire [1:0] step = dut.build_step_reg;
  wire in_check = (state == ELIM_BUILD) && (step == BLD_B0 || step == BLD_B1);
  wire [7:0] edge_start = 8'(dut.edge_start_reg);
  wire [7:0] edge_end = 8'(dut.edge_end_reg);
  wire [7:0] word_base = 8'({dut.word_addr_reg, 2'b00}) + 8'd4;
  wire [7:0] edges_later = (edge_end > word_base) ? edge_end - word_base : 8'd0;
  wire [4:0] pending_count = 5'(dut.pending_reg[0]) + 5'(dut.pending_reg[1]) +
      5'(dut.pending_reg[2]) + 5'(dut.pending_reg[3]);
  wire [4:0] rows_new = 5'(dut.rows_used_reg - dut.col_rows_reg);
  wire [C_W-1:0] steps_left = cols_used - dut.column_reg;

  // unit state
  known_state :
  assert property (@(posedge clk) !checking || state <= ELIM_CONSIST);

  unit_busy :
  assert property (@(posedge clk) !checking || (busy ? (state != ELIM_IDLE || elim_done) &&
      state != 4'd0 : (state == ELIM_IDLE || state == 4'd0) && !elim_done) &&
      (!elim_done || state == ELIM_IDLE));

  rows_within_limit :
  assert property (@(posedge clk) !checking || (dut.rows_used_reg <= `CHV_OSD_R_MAX &&
      dut.col_rows_reg <= dut.rows_used_reg));

  cleared_before_jobs :
  assert property (@(posedge clk) !checking || state == 4'd0 || clear_done);

  arrival_in_fetch :
  assert property (@(posedge clk) !checking || !busy || !ptr_arrival ||
      (state == ELIM_BUILD && step == BLD_FETCH));

`ifndef CHV_OSD_FORMAL_STATE_ONLY
  // bound, and the column and phase progress that carries it
  within_bound :
  assert property (@(posedge clk) !checking || !busy || slack_now >= 0);

  slack_clamped :
  assert property (@(posedge clk) !checking || (slack <= SLACK_MAX && (!busy || slack >= 0)));

  ptr_step_slack :
  assert property (@(posedge clk) !checking || !busy || state != ELIM_BUILD || step != BLD_PTR ||
      (slack >= 12 && dut.rows_used_reg == dut.col_rows_reg));

  fetch_step_slack :
  assert property (@(posedge clk) !checking || !busy || state != ELIM_BUILD ||
      step != BLD_FETCH || (slack >= 11 && ptr_arrival && checks_done == '0 &&
      dut.rows_used_reg == dut.col_rows_reg));

  column_registers :
  assert property (@(posedge clk) !checking || !busy || !in_check || (edge_start <= edge_end &&
      edge_end <= 8'(`CHV_OSD_E_MAX) && edge_end - edge_start == 8'(col_weight) &&
      col_weight <= `CHV_OSD_COL_WEIGHT_MAX &&
      8'(dut.last_word_reg) == (edge_end - 8'd1) >> 2 && dut.word_addr_reg <= dut.last_word_reg &&
      8'({dut.word_addr_reg, 2'b00}) + 8'd4 > edge_start));

  checks_left_b0 :
  assert property (@(posedge clk) !checking || !busy || !in_check || step != BLD_B0 ||
      (dut.pending_reg != '0 && 8'(checks_done) + 8'(pending_count) + edges_later ==
      8'(col_weight)));

  checks_left_b1 :
  assert property (@(posedge clk) !checking || !busy || !in_check || step != BLD_B1 ||
      8'(checks_done) + 8'd1 + 8'(pending_count) + edges_later == 8'(col_weight));

  check_slack :
  assert property (@(posedge clk) !checking || !busy || !in_check ||
      (slack >= 12 + 2 * (SLACK_W'(col_weight) - SLACK_W'(checks_done)) - (step == BLD_B1 ? 1 : 0) &&
      rows_new <= checks_done && dut.rows_used_reg >= dut.col_rows_reg));

  rollback_slack :
  assert property (@(posedge clk) !checking || !busy || state != ELIM_ROLLBACK || (
      dut.rows_used_reg >= dut.col_rows_reg && rows_new <= 5'd15 && slack >= SLACK_W'(rows_new) + 5));

  cover_slack :
  assert property (@(posedge clk) !checking || !busy || state != ELIM_COVER || (
      dut.wait_reg <= 2'd2 && slack >= 4 - SLACK_W'(dut.wait_reg)));

  search_slack :
  assert property (@(posedge clk) !checking || !busy || state != ELIM_SEARCH || (
      dut.column_reg < cols_used && slack >= 2 * SLACK_W'(steps_left) + 4));

  apply_slack :
  assert property (@(posedge clk) !checking || !busy || state != ELIM_APPLY || (
      dut.column_reg < cols_used && slack >= 2 * SLACK_W'(steps_left) + 3));

  consist_slack :
  assert property (@(posedge clk) !checking || !busy || state != ELIM_CONSIST || (
      dut.wait_reg <= 2'd2 && slack >= 4 - SLACK_W'(dut.wait_reg)));

  done_slack :
  assert property (@(posedge clk) !checking || !busy || state != ELIM_IDLE || slack >= 1);

`endif

  // reachability
  consistent_done_cover :
  cover property (@(posedge clk) checking && elim_done && rank != '0 &&
      elim_outcome == `CHV_OSD_ELIM_CONSISTENT);

  uncovered_done_cover :
  cover property (@(posedge clk) checking && elim_done && cols_used != '0 &&
      elim_outcome == `CHV_OSD_ELIM_UNCOVERED);

  unsolvable_done_cover :
  cover property (@(posedge clk) checking && elim_done && cols_used != '0 &&
      elim_outcome == `CHV_OSD_ELIM_UNSOLVABLE);

  overflow_done_cover :
  cover property (@(posedge clk) checking && elim_done && rows_used == `CHV_OSD_R_MAX &&
      cols_used < held_count);

endmodule

`default_nettype wire
