`include "chv_osd_formal_defs.vh"
`default_nettype none

module chv_osd_select_formal (
    input logic clk,
    input logic rst_n,

    input logic                                     job_ready,
    input logic                                     job_rejected,
    input logic [            `CHV_OSD_THRESH_W-1:0] job_threshold,
    input logic [             `CHV_OSD_LIMIT_W-1:0] job_col_limit,
    input logic [               `CHV_OSD_M_MAX-1:0] job_synd,
    input logic [`CHV_OSD_BINS*`CHV_OSD_HIST_W-1:0] job_hist,
    input logic [                 `CHV_OSD_N_W-1:0] code_n,
    input logic                                     clear_done,
    input logic                                     abort_req,
    input logic                                     header_load,
    input logic                                     result_done,
    input logic [                             63:0] hard_word,
    input logic [                             63:0] soft_rd_data,
    input logic [                             15:0] ptr_rd_start,
    input logic [                             15:0] ptr_rd_end,
    input logic [                             63:0] chk_rd_data,
    input logic [               `CHV_OSD_COL_W-1:0] list_a_index,
    input logic [               `CHV_OSD_COL_W-1:0] list_b_index,
    input logic [               `CHV_OSD_COL_W-1:0] list_c_index,
    input logic [     `CHV_OSD_FIELDS_PER_WORD-1:0] res_toggle_valid,
    input logic [`CHV_OSD_FIELDS_PER_WORD*`CHV_OSD_CHK_W-1:0] res_toggle_check
);

  localparam N_W = `CHV_OSD_N_W;
  localparam HARD_WORD_W = `CHV_OSD_HARD_WORD_W;
  localparam SLACK_W = 8;
  localparam [SLACK_W-1:0] SLACK_MAX = 63;
  localparam COUNT_W = 8;
  localparam [2:0] SEL_WALK = 3'd1;
  localparam [2:0] SEL_PREFIX = 3'd2;
  localparam [2:0] SEL_PASS = 3'd3;

  logic                             job_take;
  logic                             reject_start;
  logic                             build_start;
  logic                             core_busy;
  logic                             core_abort;
  logic                             sel_hard_rd_en;
  logic [          HARD_WORD_W-1:0] sel_hard_rd_word;
  logic [                     63:0] hard_rd_data;
  logic                             soft_rd_en;
  logic [ `CHV_OSD_SOFT_WORD_W-1:0] soft_rd_word;
  logic                             sel_ptr_rd_en;
  logic [       `CHV_OSD_VAR_W-1:0] sel_ptr_rd_col;
  logic                             sel_chk_rd_en;
  logic [  `CHV_OSD_CHK_WORD_W-1:0] sel_chk_rd_word;
  logic [       `CHV_OSD_VAR_W-1:0] list_a_var;
  logic [       `CHV_OSD_REL_W-1:0] list_a_rel;
  logic [       `CHV_OSD_REL_W-1:0] list_b_rel;
  logic [       `CHV_OSD_VAR_W-1:0] list_c_var;
  logic [         `CHV_OSD_C_W-1:0] list_count;
  logic [      `CHV_OSD_HIST_W-1:0] eligible_count;
  logic [       `CHV_OSD_M_MAX-1:0] residual;
  logic                             residual_zero;

  chv_osd_select dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_ready       (job_ready),
      .job_rejected    (job_rejected),
      .job_threshold   (job_threshold),
      .job_col_limit   (job_col_limit),
      .job_synd        (job_synd),
      .job_hist        (job_hist),
      .code_n          (code_n),
      .clear_done      (clear_done),
      .abort_req       (abort_req),
      .header_load     (header_load),
      .result_done     (result_done),
      .job_take        (job_take),
      .reject_start    (reject_start),
      .build_start     (build_start),
      .core_busy       (core_busy),
      .core_abort      (core_abort),
      .sel_hard_rd_en  (sel_hard_rd_en),
      .sel_hard_rd_word(sel_hard_rd_word),
      .hard_rd_data    (hard_rd_data),
      .soft_rd_en      (soft_rd_en),
      .soft_rd_word    (soft_rd_word),
      .soft_rd_data    (soft_rd_data),
      .sel_ptr_rd_en   (sel_ptr_rd_en),
      .sel_ptr_rd_col  (sel_ptr_rd_col),
      .sel_chk_rd_en   (sel_chk_rd_en),
      .sel_chk_rd_word (sel_chk_rd_word),
      .ptr_rd_start    (ptr_rd_start),
      .ptr_rd_end      (ptr_rd_end),
      .chk_rd_data     (chk_rd_data),
      .list_a_index    (list_a_index),
      .list_a_var      (list_a_var),
      .list_a_rel      (list_a_rel),
      .list_b_index    (list_b_index),
      .list_b_rel      (list_b_rel),
      .list_c_index    (list_c_index),
      .list_c_var      (list_c_var),
      .list_count      (list_count),
      .eligible_count  (eligible_count),
      .residual        (residual),
      .res_toggle_valid(res_toggle_valid),
      .res_toggle_check(res_toggle_check),
      .residual_zero   (residual_zero)
  );

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  logic checking;

  assign checking = !first_cycle && rst_n;

  // job followed from a take that is neither rejected nor aborted to build_start or an abort
  wire start = rst_n && job_take && !job_rejected && !core_abort;

  logic          followed;
  logic [N_W-1:0] held_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      followed <= 1'b0;
    end else if (start) begin
      followed <= 1'b1;
      held_n   <= code_n;
    end else if (build_start || core_abort) begin
      followed <= 1'b0;
    end
  end

  reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  code_stable :
  assume property (@(posedge clk) !followed || code_n == held_n);

  code_in_range :
  assume property (@(posedge clk) !start || (code_n != '0 && code_n <= `CHV_OSD_N_MAX));

  // hard RAM, a free word one cycle after each read and held until the next, zero at or above N
  logic [63:0] hard_held;
  wire  [N_W+5:0] word_base = {sel_hard_rd_word, 6'd0};
  logic [63:0] pad_mask;

  always_comb begin
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      pad_mask[bit_index] = (word_base + bit_index) >= code_n;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_hard_rd_en) begin
      hard_held <= hard_word & ~pad_mask;
    end
  end

  assign hard_rd_data = hard_held;

  // pointers of the column read in the cycle before
  logic        ptr_arrival;
  wire  [15:0] weight = ptr_rd_end - ptr_rd_start;
  wire  [15:0] first_word = ptr_rd_start >> 2;
  wire  [15:0] last_word = (ptr_rd_end - 16'd1) >> 2;
  wire  [ 7:0] words = (weight == 16'd0) ? 8'd0 : 8'(last_word - first_word + 16'd1);

  always_ff @(posedge clk) begin
    ptr_arrival <= rst_n && sel_ptr_rd_en;
  end

  pointers_ordered :
  assume property (@(posedge clk) !ptr_arrival || (ptr_rd_start <= ptr_rd_end &&
      ptr_rd_end <= `CHV_OSD_E_MAX && weight <= `CHV_OSD_COL_WEIGHT_MAX));

  // cycles left of the start and residual terms, 4 + ceil(N/64) + 8 at the take, less one a
  // cycle, plus W_j + 1 when the pointers of a column arrive, clamped at 63 which only lowers it
  wire [COUNT_W-1:0] hard_words = COUNT_W'((code_n + 8'd63) >> 6);
  wire [COUNT_W-1:0] soft_words = COUNT_W'((held_n + 8'd7) >> 3);
  wire [SLACK_W-1:0] credit = ptr_arrival ? words + 8'd1 : 8'd0;
  wire [2:0] state = dut.state_reg;
  wire walking = followed && state == SEL_WALK && !core_abort;
  wire selecting = followed && (state == SEL_PREFIX || state == SEL_PASS) && !core_abort;

  logic [SLACK_W-1:0] left;
  wire  [SLACK_W-1:0] left_spent = left + credit - 8'd1;

  always_ff @(posedge clk) begin
    if (start) begin
      left <= SLACK_W'(`CHV_OSD_BOUND_START) + hard_words +
          SLACK_W'(`CHV_OSD_BOUND_RESIDUAL) - 8'd1;
    end else if (walking) begin
      left <= (left_spent > SLACK_MAX) ? SLACK_MAX : left_spent;
    end
  end

  // selection, cycles from the one after the walk's last through build_start
  logic [COUNT_W-1:0] elapsed;

  always_ff @(posedge clk) begin
    if (walking) begin
      elapsed <= '0;
    end else if (selecting && elapsed != '1) begin
      elapsed <= elapsed + 1'b1;
    end
  end

  first_read_after_take :
  assert property (@(posedge clk) !checking || !$past(start) || core_abort ||
      (sel_hard_rd_en && sel_hard_rd_word == '0));

`ifndef CHV_OSD_FORMAL_NO_WALK_BOUND
  residual_within_bound :
  assert property (@(posedge clk) !checking || !walking || left + credit >= 8'd1);
`endif

  selection_within_bound :
  assert property (@(posedge clk) !checking || !selecting ||
      elapsed + 8'd1 <= soft_words + COUNT_W'(`CHV_OSD_BOUND_SELECT));

  // selection progress against the cycles since the walk
  localparam SOFT_WORD_W = `CHV_OSD_SOFT_WORD_W;

  wire [COUNT_W-1:0] pass_cycle = elapsed - 8'd18;
  wire [SOFT_WORD_W-1:0] pass_word = SOFT_WORD_W'(pass_cycle);
  wire prefix_idle = !dut.prefix_run_reg && !dut.group_valid_reg && !dut.local_valid_reg;
  wire pass_idle = !dut.pass_run_reg && !dut.soft_wait_reg && !dut.lanes_valid_reg &&
      !dut.place_valid_reg && !dut.build_start_reg;

  job_states :
  assert property (@(posedge clk) !checking || !followed || ((state == SEL_WALK ||
      state == SEL_PREFIX || state == SEL_PASS) && held_n != '0 && held_n <= `CHV_OSD_N_MAX));

  walk_before_selection :
  assert property (@(posedge clk) !checking || !walking || (prefix_idle && pass_idle));

  prefix_progress :
  assert property (@(posedge clk) !checking || !selecting || state != SEL_PREFIX || (
      pass_idle && elapsed <= 8'd17 &&
      dut.prefix_run_reg == (elapsed <= 8'd15) &&
      (!dut.prefix_run_reg || dut.prefix_group_reg == elapsed[3:0]) &&
      dut.group_valid_reg == (elapsed >= 8'd1 && elapsed <= 8'd16) &&
      (!dut.group_valid_reg || dut.group_index_reg == 4'(elapsed - 8'd1)) &&
      dut.local_valid_reg == (elapsed >= 8'd2 && elapsed <= 8'd17) &&
      (!dut.local_valid_reg || dut.local_index_reg == 4'(elapsed - 8'd2))));

  pass_progress :
  assert property (@(posedge clk) !checking || !selecting || state != SEL_PASS || (
      prefix_idle && elapsed >= 8'd18 && pass_cycle <= soft_words + 8'd3 &&
      dut.pass_run_reg == (pass_cycle < soft_words) &&
      (!dut.pass_run_reg || dut.pass_word_reg == pass_word) &&
      dut.soft_wait_reg == (pass_cycle >= 8'd1 && pass_cycle <= soft_words) &&
      (!dut.soft_wait_reg || dut.soft_word_reg == pass_word - 1'b1) &&
      dut.lanes_valid_reg == (pass_cycle >= 8'd2 && pass_cycle <= soft_words + 8'd1) &&
      (!dut.lanes_valid_reg || dut.lanes_word_reg == pass_word - 2'd2) &&
      dut.place_valid_reg == (pass_cycle >= 8'd3 && pass_cycle <= soft_words + 8'd2) &&
      (!dut.place_valid_reg || dut.place_word_reg == pass_word - 2'd3) &&
      dut.build_start_reg == (pass_cycle == soft_words + 8'd3)));

`ifndef CHV_OSD_FORMAL_NO_WALK_BOUND
`ifndef CHV_OSD_FORMAL_NO_WALK_INDUCTION
  // set hard decisions read and not yet passed to a pointer read, and the words read in order
  logic hard_arrival;
  logic [COUNT_W-1:0] owed;
  logic [HARD_WORD_W:0] words_read;
  wire [COUNT_W-1:0] arrived = hard_arrival ? COUNT_W'($countones(hard_held)) : '0;

  always_ff @(posedge clk) begin
    hard_arrival <= rst_n && sel_hard_rd_en;
    if (start) begin
      owed <= '0;
      words_read <= '0;
    end else if (walking) begin
      owed <= owed + arrived - {7'd0, sel_ptr_rd_en};
      words_read <= words_read + {{HARD_WORD_W{1'b0}}, sel_hard_rd_en};
    end
  end

  words_in_order :
  assert property (@(posedge clk) !checking || !walking || !sel_hard_rd_en ||
      {1'b0, sel_hard_rd_word} == words_read);

  reads_match_bits :
  assert property (@(posedge clk) !checking || !walking || dut.state_next != SEL_PREFIX || (
      owed + arrived == {7'd0, sel_ptr_rd_en} && words_read == (HARD_WORD_W + 1)'(hard_words)));

  // walk potential, the larger of the credited words left in the word stage with its drain and
  // the latest arrival upstream less one cycle for every column ahead of it, plus 3
  localparam CHK_WORD_W = `CHV_OSD_CHK_WORD_W;

  function automatic int span_cost(input logic [15:0] first, input logic [15:0] last);
    if (last == first) return 1;
    return int'(((last - 16'd1) >> 2) - (first >> 2)) + 2;
  endfunction

  function automatic logic span_ordered(input logic [15:0] first, input logic [15:0] last);
    return first <= last && last <= `CHV_OSD_E_MAX && last - first <= `CHV_OSD_COL_WEIGHT_MAX;
  endfunction

  wire [1:0] span_count = dut.u_walk.span_count_reg;
  wire [1:0] index_count = dut.index_count_reg;
  wire head = dut.u_walk.span_rd_reg;
  wire hold_items = dut.hold_valid_reg && hard_held != 64'd0;
  wire [HARD_WORD_W:0] unissued = dut.scan_issued_reg ? '0 :
      (HARD_WORD_W + 1)'(hard_words) - {1'b0, dut.scan_addr_reg};
  logic [15:0] head_first;
  logic [15:0] head_last;
  logic [15:0] next_first;
  logic [15:0] next_last;
  int pending;
  int drain;
  int arrival;
  int potential;

  always_comb begin
    head_first = dut.u_walk.span_start_reg[head];
    head_last = dut.u_walk.span_end_reg[head];
    next_first = dut.u_walk.span_start_reg[!head];
    next_last = dut.u_walk.span_end_reg[!head];
    pending = dut.u_walk.col_active_reg ?
        int'(dut.u_walk.word_last_reg) - int'(dut.u_walk.word_cur_reg) + 1 : 0;
    if (span_count != 2'd0) begin
      pending += span_cost(head_first, head_last);
    end
    if (span_count == 2'd2) begin
      pending += span_cost(next_first, next_last);
    end
    drain = (dut.u_walk.col_active_reg || span_count != 2'd0 || dut.u_walk.apply_valid_reg) ? 3 :
        (dut.u_walk.tog_valid_reg != '0 || dut.hold_valid_reg) ? 2 : 1;
    arrival = 0;
    if (unissued != '0) begin
      arrival = 4 + int'(unissued) - int'(ptr_arrival) - int'(index_count);
    end else if (hold_items && !dut.bits_valid_reg) begin
      arrival = 4 - int'(ptr_arrival) - int'(index_count);
    end else if (dut.bits_valid_reg) begin
      arrival = (index_count == 2'd0 ? 3 : 2) - int'(ptr_arrival);
    end else if (index_count != 2'd0) begin
      arrival = 2 - int'(ptr_arrival);
    end else if (ptr_arrival) begin
      arrival = 1;
    end
    potential = pending + drain;
    if (arrival != 0 && arrival + 3 > potential) begin
      potential = arrival + 3;
    end
  end

  walk_potential :
  assert property (@(posedge clk) !checking || !walking || int'(left) >= potential);

  walk_stages :
  assert property (@(posedge clk) !checking || !walking || (
      ptr_arrival == dut.u_walk.ptr_wait_reg && index_count <= 2'd2 &&
      {1'b0, span_count} + {2'b0, ptr_arrival} <= 3'd2 &&
      (!dut.bits_valid_reg || (dut.bits_reg != 64'd0 &&
      dut.bits_multi_reg == ($countones(dut.bits_reg) > 1))) &&
      (!dut.u_walk.col_active_reg || dut.u_walk.word_cur_reg <= dut.u_walk.word_last_reg) &&
      (span_count == 2'd0 || span_ordered(head_first, head_last)) &&
      (span_count != 2'd2 || span_ordered(next_first, next_last)) &&
      (dut.scan_issued_reg || {1'b0, dut.scan_addr_reg} < (HARD_WORD_W + 1)'(hard_words)) &&
      dut.u_walk.span_wr_reg == (head ^ span_count[0]) &&
      dut.index_wr_reg == (dut.index_rd_reg ^ index_count[0]) &&
      (dut.scan_issued_reg || (!dut.bits_valid_reg && index_count == 2'd0 && !ptr_arrival &&
      span_count == 2'd0 && !dut.u_walk.col_active_reg && !dut.u_walk.apply_valid_reg &&
      dut.u_walk.tog_valid_reg == '0 && dut.hold_valid_reg == (dut.scan_addr_reg != '0))) &&
      hard_arrival == (dut.hold_valid_reg && $past(sel_hard_rd_en)) &&
      owed + arrived == (dut.hold_valid_reg ? COUNT_W'($countones(hard_held)) : '0) +
      (dut.bits_valid_reg ? COUNT_W'($countones(dut.bits_reg)) : '0) + {6'd0, index_count} &&
      words_read == (dut.scan_issued_reg ? (HARD_WORD_W + 1)'(hard_words) :
      {1'b0, dut.scan_addr_reg})));
`endif
`endif

  // reachability
  walk_done_cover :
  cover property (@(posedge clk) checking && selecting && elapsed == '0 &&
      dut.u_walk.held_valid_reg && held_n > 8'd64);

  build_cover :
  cover property (@(posedge clk) checking && followed && build_start);

  abort_in_pass_cover :
  cover property (@(posedge clk) checking && followed && state == SEL_PASS && core_abort);

endmodule

`default_nettype wire
