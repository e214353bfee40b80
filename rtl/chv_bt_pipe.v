`include "chv_defs.vh"

module chv_bt_pipe #(
    parameter ROW_W         = 9,
    parameter W_W           = 9,
    parameter SLOTS_W       = 7,
    parameter PERF_CYCLES_W = 10,
    parameter PERF_SLOTS_W  = 15
) (
    input wire clk,
    input wire rst_n,

    input wire [        W_W-1:0] code_w,
    input wire                   sweep_start,
    input wire [`CHV_ITER_W-1:0] sweep_limit,
    input wire                   run_zero_r,
    input wire                   run_restore,
    input wire                   run_force,
    input wire                   pass_start,
    input wire                   decide_go,
    input wire                   decide_any,
    input wire                   drop,
    input wire                   sweep_decide,

    // pipeline control
    input  wire             rd_stall,
    output wire             pipe_adv_front,
    output wire             pipe_adv_back,
    output wire             is_valid,
    output wire [ROW_W-1:0] is_row,
    output wire             is_restore,
    output wire             de_valid,
    output wire [ROW_W-1:0] de_row,
    output wire             rd_valid,
    output wire [ROW_W-1:0] rd_row,
    output wire             rd_zero_r,
    output wire             rd_parity,
    output wire             rd_restore,
    output wire             rd_force_en,
    output wire             sc_valid,
    output wire             wb_valid,
    output wire [ROW_W-1:0] wb_row,
    output wire             wb_parity,
    output wire             pa_valid,
    output wire             pa_parity,
    output wire             pa_last_row,
    output wire             os_valid,
    output wire             os_parity,
    output wire             os_first_row,
    output wire             os_last_row,

    // per-sweep totals, valid with sweep_decide
    input  wire [      SLOTS_W-1:0] de_slots,
    output wire [PERF_CYCLES_W-1:0] perf_cycles,
    output wire [ PERF_SLOTS_W-1:0] perf_slots
);

  // issue counters
  reg                    issue_valid_reg;
  reg  [      ROW_W-1:0] issue_row_reg;
  reg  [`CHV_ITER_W-1:0] issue_sweep_reg;
  reg                    issue_parity_reg;

  // stage registers
  reg                    de_valid_reg;
  reg  [      ROW_W-1:0] de_row_reg;
  reg                    de_first_reg;
  reg                    de_last_reg;
  reg                    de_parity_reg;
  reg                    de_zero_r_reg;
  reg                    de_restore_reg;
  reg                    de_force_reg;
  reg                    rd_valid_reg;
  reg  [      ROW_W-1:0] rd_row_reg;
  reg                    rd_first_reg;
  reg                    rd_last_reg;
  reg                    rd_parity_reg;
  reg                    rd_zero_r_reg;
  reg                    rd_restore_reg;
  reg                    rd_force_reg;
  reg                    sc_valid_reg;
  reg  [      ROW_W-1:0] sc_row_reg;
  reg                    sc_first_reg;
  reg                    sc_last_reg;
  reg                    sc_parity_reg;
  reg                    wb_valid_reg;
  reg  [      ROW_W-1:0] wb_row_reg;
  reg                    wb_first_reg;
  reg                    wb_last_reg;
  reg                    wb_parity_reg;
  reg                    pa_valid_reg;
  reg                    pa_first_reg;
  reg                    pa_last_reg;
  reg                    pa_parity_reg;
  reg                    os_valid_reg;
  reg                    os_first_reg;
  reg                    os_last_reg;
  reg                    os_parity_reg;

  // a sweep or pass whose first row has left WB and whose summary has not been decided
  reg                    decision_open_reg;

  wire                   wb_hold;
  wire [        W_W-1:0] last_row;
  wire                   unused_last_row;
  wire                   is_first;
  wire                   is_last;
  wire                   is_zero_r;
  wire                   is_run_first;
  wire                   is_restore_row;
  wire                   issue_fire;
  wire                   issue_end;

  assign is_first = (issue_row_reg == {ROW_W{1'b0}});
  assign last_row = code_w - 1'b1;
  assign unused_last_row = ^last_row;
  assign is_last = (issue_row_reg == last_row[ROW_W-1:0]);
  assign is_run_first = (issue_sweep_reg == {`CHV_ITER_W{1'b0}}) & ~issue_parity_reg;
  assign is_zero_r = is_run_first & run_zero_r;
  assign is_restore_row = is_run_first & run_restore;

  // hold and advance
  // The held row is released in the decision cycle itself, so its write shares
  // the clock edge with the hard decision copies. A decision that ends the job
  // keeps the hold, so the row is dropped without writing.
  assign wb_hold = wb_valid_reg & wb_first_reg & decision_open_reg & ~decide_go;
  assign pipe_adv_back = ~wb_hold;
  assign pipe_adv_front = pipe_adv_back & ~rd_stall;

  assign issue_fire = issue_valid_reg & pipe_adv_front;
  assign issue_end = issue_parity_reg | (issue_sweep_reg + 1'b1 == sweep_limit);

  // issue
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
      issue_row_reg <= {ROW_W{1'b0}};
      issue_sweep_reg <= {`CHV_ITER_W{1'b0}};
      issue_parity_reg <= 1'b0;
    end else if (drop) begin
      issue_valid_reg <= 1'b0;
    end else if (sweep_start || pass_start) begin
      issue_valid_reg <= 1'b1;
      issue_row_reg <= {ROW_W{1'b0}};
      issue_sweep_reg <= {`CHV_ITER_W{1'b0}};
      issue_parity_reg <= pass_start;
    end else if (issue_fire) begin
      if (is_last) begin
        issue_row_reg   <= {ROW_W{1'b0}};
        issue_sweep_reg <= issue_sweep_reg + 1'b1;
        if (issue_end) begin
          issue_valid_reg <= 1'b0;
        end
      end else begin
        issue_row_reg <= issue_row_reg + 1'b1;
      end
    end
  end

  // stage valids
  always @(posedge clk) begin
    if (!rst_n || drop) begin
      de_valid_reg <= 1'b0;
      rd_valid_reg <= 1'b0;
      sc_valid_reg <= 1'b0;
      wb_valid_reg <= 1'b0;
    end else begin
      if (pipe_adv_front) begin
        de_valid_reg <= issue_valid_reg;
        rd_valid_reg <= de_valid_reg;
      end
      if (pipe_adv_back) begin
        sc_valid_reg <= rd_valid_reg & ~rd_stall;
        wb_valid_reg <= sc_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pa_valid_reg <= 1'b0;
      os_valid_reg <= 1'b0;
      decision_open_reg <= 1'b0;
    end else begin
      pa_valid_reg <= wb_valid_reg & pipe_adv_back & ~drop;
      os_valid_reg <= pa_valid_reg;
      if (drop) begin
        decision_open_reg <= 1'b0;
      end else if (wb_valid_reg && wb_first_reg && pipe_adv_back) begin
        decision_open_reg <= 1'b1;
      end else if (decide_any) begin
        decision_open_reg <= 1'b0;
      end
    end
  end

  // stage flags, qualified by the valids
  always @(posedge clk) begin
    if (pipe_adv_front) begin
      de_row_reg <= issue_row_reg;
      de_first_reg <= is_first;
      de_last_reg <= is_last;
      de_parity_reg <= issue_parity_reg;
      de_zero_r_reg <= is_zero_r;
      de_restore_reg <= is_restore_row;
      de_force_reg <= is_run_first & run_force;
      rd_row_reg <= de_row_reg;
      rd_first_reg <= de_first_reg;
      rd_last_reg <= de_last_reg;
      rd_parity_reg <= de_parity_reg;
      rd_zero_r_reg <= de_zero_r_reg;
      rd_restore_reg <= de_restore_reg;
      rd_force_reg <= de_force_reg;
    end
    if (pipe_adv_back) begin
      sc_row_reg <= rd_row_reg;
      sc_first_reg <= rd_first_reg;
      sc_last_reg <= rd_last_reg;
      sc_parity_reg <= rd_parity_reg;
      wb_row_reg <= sc_row_reg;
      wb_first_reg <= sc_first_reg;
      wb_last_reg <= sc_last_reg;
      wb_parity_reg <= sc_parity_reg;
    end
    pa_first_reg  <= wb_first_reg;
    pa_last_reg   <= wb_last_reg;
    pa_parity_reg <= wb_parity_reg;
    os_first_reg  <= pa_first_reg;
    os_last_reg   <= pa_last_reg;
    os_parity_reg <= pa_parity_reg;
  end

  // sweep totals
  // A record is queued when a sweep's last row leaves DE and popped at its decision. Five entries
  // cover W = 1, where one sweep waits for its decision and DE to WB hold one sweep each.
  localparam RECORDS = 5;
  localparam RECORD_COUNT_W = 3;
  localparam RECORD_W = PERF_CYCLES_W + PERF_SLOTS_W;

  reg  [   PERF_CYCLES_W-1:0] span_reg;
  reg  [   PERF_CYCLES_W-1:0] de_span_reg;
  reg  [    PERF_SLOTS_W-1:0] slot_sum_reg;
  reg  [RECORDS*RECORD_W-1:0] records_reg;
  reg  [RECORDS*RECORD_W-1:0] records_next;
  reg  [  RECORD_COUNT_W-1:0] record_count_reg;

  wire [   PERF_CYCLES_W-1:0] issue_span;
  wire                        de_leave;
  wire [    PERF_SLOTS_W-1:0] de_slot_sum;
  wire                        record_push;
  wire [  RECORD_COUNT_W-1:0] record_index;

  assign issue_span = is_first ? {{(PERF_CYCLES_W - 1) {1'b0}}, 1'b1} : span_reg + 1'b1;
  assign de_leave = de_valid_reg & pipe_adv_front & ~de_parity_reg;
  assign de_slot_sum = (de_first_reg ? {PERF_SLOTS_W{1'b0}} : slot_sum_reg) +
      {{(PERF_SLOTS_W - SLOTS_W) {1'b0}}, de_slots};
  assign record_push = de_leave & de_last_reg & ~drop;
  assign record_index = record_count_reg - {{(RECORD_COUNT_W - 1) {1'b0}}, sweep_decide};

  always @(posedge clk) begin
    if (!rst_n) begin
      span_reg <= {PERF_CYCLES_W{1'b0}};
    end else if (issue_fire && is_first) begin
      span_reg <= {{(PERF_CYCLES_W - 1) {1'b0}}, 1'b1};
    end else if (issue_valid_reg) begin
      span_reg <= span_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pipe_adv_front) begin
      de_span_reg <= issue_span;
    end
    if (de_leave) begin
      slot_sum_reg <= de_slot_sum;
    end
  end

  always @* begin
    records_next = sweep_decide ? (records_reg >> RECORD_W) : records_reg;
    if (record_push) begin
      records_next[record_index*RECORD_W+:RECORD_W] = {de_span_reg, de_slot_sum};
    end
  end

  always @(posedge clk) begin
    records_reg <= records_next;
  end

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      record_count_reg <= {RECORD_COUNT_W{1'b0}};
    end else begin
      record_count_reg <= record_index + {{(RECORD_COUNT_W - 1) {1'b0}}, record_push};
    end
  end

  assign perf_cycles = records_reg[PERF_SLOTS_W+:PERF_CYCLES_W];
  assign perf_slots = records_reg[0+:PERF_SLOTS_W];

  assign is_valid = issue_valid_reg;
  assign is_row = issue_row_reg;
  assign is_restore = issue_valid_reg & is_restore_row;
  assign de_valid = de_valid_reg;
  assign de_row = de_row_reg;
  assign rd_valid = rd_valid_reg;
  assign rd_row = rd_row_reg;
  assign rd_zero_r = rd_zero_r_reg;
  assign rd_parity = rd_parity_reg;
  assign rd_restore = rd_valid_reg & rd_restore_reg;
  assign rd_force_en = rd_valid_reg & rd_force_reg;
  assign sc_valid = sc_valid_reg;
  assign wb_valid = wb_valid_reg;
  assign wb_row = wb_row_reg;
  assign wb_parity = wb_parity_reg;
  assign pa_valid = pa_valid_reg;
  assign pa_parity = pa_parity_reg;
  assign pa_last_row = pa_valid_reg & pa_last_reg;
  assign os_valid = os_valid_reg;
  assign os_parity = os_parity_reg;
  assign os_first_row = os_first_reg;
  assign os_last_row = os_last_reg;

endmodule
