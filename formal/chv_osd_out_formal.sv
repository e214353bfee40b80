`include "chv_osd_formal_defs.vh"
`default_nettype none

module chv_osd_out_formal (
    input logic clk,
    input logic rst_n,

    input logic                      job_take,
    input logic                      reject_start,
    input logic                      elim_done,
    input logic [               1:0] elim_outcome,
    input logic                      cs_done,
    input logic                      core_abort,
    input logic [`CHV_OSD_TAG_W-1:0] job_tag,
    input logic [`CHV_OSD_ERR_W-1:0] job_error,
    input logic [  `CHV_OSD_N_W-1:0] code_n,

    input logic [     `CHV_OSD_C_W-1:0] list_count,
    input logic [  `CHV_OSD_HIST_W-1:0] eligible_count,
    input logic [     `CHV_OSD_C_W-1:0] cols_used,
    input logic [     `CHV_OSD_R_W-1:0] rows_used,
    input logic [     `CHV_OSD_C_W-1:0] rank,
    input logic [   `CHV_OSD_R_MAX-1:0] col_bits,
    input logic                         col_pivot,
    input logic [  `CHV_OSD_CAND_W-1:0] best_candidate,
    input logic [  `CHV_OSD_COST_W-1:0] best_cost,
    input logic [  `CHV_OSD_CAND_W-1:0] cand_count,
    input logic [`CHV_OSD_LAMBDA_W-1:0] order_used,
    input logic [   `CHV_OSD_R_MAX-1:0] best_rows,
    input logic [                  1:0] best_flip_valid,
    input logic [ 2*`CHV_OSD_COL_W-1:0] best_flip_index,

    input logic [`CHV_OSD_VAR_W-1:0] list_c_var,
    input logic [              15:0] ptr_rd_start,
    input logic [              15:0] ptr_rd_end,
    input logic [              63:0] chk_rd_data,
    input logic                      residual_zero,
    input logic [              63:0] hard_rd_data,
    input logic                      m_axis_tready
);

  localparam TAG_W = `CHV_OSD_TAG_W;
  localparam STATUS_W = `CHV_OSD_STATUS_W;
  localparam N_W = `CHV_OSD_N_W;
  localparam COUNT_W = 8;
  localparam C_MAX = `CHV_OSD_C_MAX;

  logic                                               final_rotate;
  logic [                         `CHV_OSD_COL_W-1:0] list_c_index;
  logic                                               out_ptr_rd_en;
  logic [                         `CHV_OSD_VAR_W-1:0] out_ptr_rd_col;
  logic                                               out_chk_rd_en;
  logic [                    `CHV_OSD_CHK_WORD_W-1:0] out_chk_rd_word;
  logic [               `CHV_OSD_FIELDS_PER_WORD-1:0] res_toggle_valid;
  logic [`CHV_OSD_FIELDS_PER_WORD*`CHV_OSD_CHK_W-1:0] res_toggle_check;
  logic                                               out_hard_rd_en;
  logic [                   `CHV_OSD_HARD_WORD_W-1:0] out_hard_rd_word;
  logic [                                       63:0] m_axis_tdata;
  logic [                                TAG_W-1:0] m_axis_tuser;
  logic                                               m_axis_tlast;
  logic                                               m_axis_tvalid;
  logic                                               header_load;
  logic                                               result_done;
  logic                                               result_busy;
  logic [                             STATUS_W-1:0] result_status;

  chv_osd_out dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_take        (job_take),
      .reject_start    (reject_start),
      .elim_done       (elim_done),
      .elim_outcome    (elim_outcome),
      .cs_done         (cs_done),
      .core_abort      (core_abort),
      .job_tag         (job_tag),
      .job_error       (job_error),
      .code_n          (code_n),
      .list_count      (list_count),
      .eligible_count  (eligible_count),
      .cols_used       (cols_used),
      .rows_used       (rows_used),
      .rank            (rank),
      .col_bits        (col_bits),
      .col_pivot       (col_pivot),
      .best_candidate  (best_candidate),
      .best_cost       (best_cost),
      .cand_count      (cand_count),
      .order_used      (order_used),
      .best_rows       (best_rows),
      .best_flip_valid (best_flip_valid),
      .best_flip_index (best_flip_index),
      .final_rotate    (final_rotate),
      .list_c_index    (list_c_index),
      .list_c_var      (list_c_var),
      .out_ptr_rd_en   (out_ptr_rd_en),
      .out_ptr_rd_col  (out_ptr_rd_col),
      .out_chk_rd_en   (out_chk_rd_en),
      .out_chk_rd_word (out_chk_rd_word),
      .ptr_rd_start    (ptr_rd_start),
      .ptr_rd_end      (ptr_rd_end),
      .chk_rd_data     (chk_rd_data),
      .res_toggle_valid(res_toggle_valid),
      .res_toggle_check(res_toggle_check),
      .residual_zero   (residual_zero),
      .out_hard_rd_en  (out_hard_rd_en),
      .out_hard_rd_word(out_hard_rd_word),
      .hard_rd_data    (hard_rd_data),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .header_load     (header_load),
      .result_done     (result_done),
      .result_busy     (result_busy),
      .result_status   (result_status)
  );

  logic first_cycle = 1'b1;
  logic settled;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    settled <= rst_n;
  end

  // job flow as the other units drive it
  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_ELIM = 2'd1;
  localparam [1:0] PH_CS = 2'd2;
  localparam [1:0] PH_OUT = 2'd3;

  logic [         1:0] phase;
  logic                in_job;
  logic                live;
  logic                loaded;
  logic [   TAG_W-1:0] held_tag;
  logic [     N_W-1:0] held_n;
  logic                held_rejected;
  logic                final_path;
  logic [STATUS_W-1:0] expected_status;

  wire                 take_live = job_take && !reject_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase  <= PH_IDLE;
      in_job <= 1'b0;
      live   <= 1'b0;
      loaded <= 1'b0;
    end else begin
      live <= (live || take_live) && !header_load && !result_done;
      if (job_take) begin
        in_job          <= 1'b1;
        loaded          <= header_load;
        held_tag        <= job_tag;
        held_n          <= code_n;
        held_rejected   <= reject_start;
        final_path      <= 1'b0;
        expected_status <= reject_start ? `CHV_OSD_ST_REJECTED : `CHV_OSD_ST_ABORTED;
        phase           <= (reject_start || core_abort) ? PH_OUT : PH_ELIM;
      end else begin
        if (header_load) begin
          loaded <= 1'b1;
        end else if (result_done) begin
          loaded <= 1'b0;
        end
        if (result_done) begin
          in_job <= 1'b0;
          phase  <= PH_IDLE;
        end
        if (core_abort) begin
          expected_status <= `CHV_OSD_ST_ABORTED;
          phase <= PH_OUT;
        end else if (elim_done) begin
          expected_status <= (elim_outcome == `CHV_OSD_ELIM_UNCOVERED) ? `CHV_OSD_ST_UNCOVERED :
              `CHV_OSD_ST_UNSOLVABLE;
          phase <= (elim_outcome == `CHV_OSD_ELIM_CONSISTENT) ? PH_CS : PH_OUT;
        end else if (cs_done) begin
          final_path <= 1'b1;
          phase <= PH_OUT;
        end
      end
    end
  end

  // select, elim and cs
  reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  take_when_idle :
  assume property (@(posedge clk) !job_take || !in_job);

  reject_at_take :
  assume property (@(posedge clk) !reject_start || job_take);

  abort_while_live :
  assume property (@(posedge clk) !core_abort || live || take_live);

  elim_done_once :
  assume property (@(posedge clk) !elim_done || (phase == PH_ELIM && elim_outcome != 2'd3));

  cs_done_once :
  assume property (@(posedge clk) !cs_done || phase == PH_CS);

  wire [N_W-1:0] code_words = N_W'((held_n + 8'd63) >> 6);

  // the residual walk alone reads every hard-decision word, so the bitmap clear started at
  // the take is over before the elimination can end
  logic [COUNT_W-1:0] since_take;

  always_ff @(posedge clk) begin
    if (!rst_n || job_take) begin
      since_take <= '0;
    end else if (since_take != '1) begin
      since_take <= since_take + 1'b1;
    end
  end

  elim_after_clear :
  assume property (@(posedge clk) !elim_done || since_take > COUNT_W'(code_words));

  // intake and table hold the head job and the code during a job
  head_job_stable :
  assume property (@(posedge clk) !in_job || job_tag == held_tag);

  code_stable :
  assume property (@(posedge clk) !in_job || code_n == held_n);

  code_in_range :
  assume property (@(posedge clk) !in_job || held_rejected ||
      (code_n != '0 && code_n <= `CHV_OSD_N_MAX));

  // a committed table has ascending pointers and columns of at most COL_WEIGHT_MAX edges
  wire        ptr_arrival = dut.u_walk.ptr_wait_reg;
  wire [15:0] weight = ptr_rd_end - ptr_rd_start;
  wire [ 7:0] words = (weight == 16'd0) ? 8'd0 :
      8'(((ptr_rd_end - 16'd1) >> 2) - (ptr_rd_start >> 2) + 16'd1);

  pointers_ordered :
  assume property (@(posedge clk) !ptr_arrival || (ptr_rd_start <= ptr_rd_end &&
      ptr_rd_end <= `CHV_OSD_E_MAX && weight <= `CHV_OSD_COL_WEIGHT_MAX));

  // cycles left of the final check term: C_MAX + 16 at cs_done, less one a cycle until the
  // header, plus W_j + 2 when the pointers of a column with x = 1 arrive, clamped at 100 to
  // keep it from wrapping, which only lowers it
  logic signed [7:0] final_slack;
  wire final_window = in_job && final_path && phase == PH_OUT && !loaded && !header_load;
  wire signed [7:0] final_slack_now = final_slack - 8'sd1 +
      (ptr_arrival ? $signed(words + 8'd2) : 8'sd0);

  always_ff @(posedge clk) begin
    if (cs_done) begin
      final_slack <= 8'(C_MAX + 16);
    end else if (final_window) begin
      final_slack <= (final_slack_now > 8'sd100) ? 8'sd100 : final_slack_now;
    end
  end

  // result packet
  logic [COUNT_W-1:0] beat;
  logic               correction;
  wire                m_fire = m_axis_tvalid && m_axis_tready;
  wire                stall = m_axis_tvalid && !m_axis_tready;
  wire [STATUS_W-1:0] head_status = m_axis_tdata[`CHV_OSD_RES0_STATUS_LSB+:STATUS_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (m_fire) begin
      beat <= m_axis_tlast ? '0 : beat + 1'b1;
      if (beat == '0) begin
        correction <= m_axis_tdata[`CHV_OSD_RES0_CORR];
      end
    end
  end

  // phase counters, less every cycle with a result beat held back
  logic [COUNT_W-1:0] final_count;
  logic [COUNT_W-1:0] result_count;
  logic [COUNT_W-1:0] abort_count;
  logic [COUNT_W-1:0] job_count;
  logic               aborted;
  logic               stalled;

  wire                result_step = (loaded || header_load) && !stall && in_job;
  wire                abort_step = aborted && !stall && in_job;
  wire [COUNT_W-1:0]  result_now = result_count + {7'd0, result_step};
  wire [COUNT_W-1:0]  abort_now = abort_count + {7'd0, abort_step};
  wire [COUNT_W-1:0]  job_now = job_count + {7'd0, !stall && in_job};

  always_ff @(posedge clk) begin
    if (!rst_n || job_take) begin
      final_count  <= '0;
      result_count <= '0;
      abort_count  <= '0;
      job_count    <= '0;
      aborted      <= core_abort && rst_n;
      stalled      <= 1'b0;
    end else begin
      if (phase == PH_OUT && !loaded && !header_load) begin
        final_count <= final_count + 1'b1;
      end
      if (result_step && result_count != '1) begin
        result_count <= result_now;
      end
      if (abort_step && abort_count != '1) begin
        abort_count <= abort_now;
      end
      if (in_job && !stall && job_count != '1) begin
        job_count <= job_now;
      end
      if (core_abort) begin
        aborted <= 1'b1;
      end
      if (stall) begin
        stalled <= 1'b1;
      end
    end
  end

  logic checking;

  assign checking = !first_cycle && rst_n && settled;

  // unit state against the job flow
  localparam [2:0] OUT_IDLE = 3'd0;
  localparam [2:0] OUT_XPASS = 3'd1;
  localparam [2:0] OUT_ZERO = 3'd2;
  localparam [2:0] OUT_HEAD0 = 3'd3;
  localparam [2:0] OUT_CORR = 3'd4;
  localparam [2:0] OUT_SEND = 3'd5;

  wire [2:0] state = dut.state_reg;
  wire [STATUS_W-1:0] status = dut.status_reg;
  wire sending = (state == OUT_CORR) || (state == OUT_SEND);
  wire result_idle = !dut.m_valid_reg && !dut.busy_reg && dut.queue_count_reg == 2'd0 &&
      !dut.rd_wait_reg && !dut.rd_left_reg;

  flow_model :
  assert property (@(posedge clk) !checking || (in_job == (phase != PH_IDLE) &&
      live == (in_job && !loaded) && (!loaded || phase == PH_OUT) &&
      (!in_job || !final_path || phase == PH_OUT) &&
      (!in_job || !held_rejected || (loaded && !final_path &&
      expected_status == `CHV_OSD_ST_REJECTED))));

  status_register :
  assert property (@(posedge clk) !checking || !in_job || !loaded || status == expected_status ||
      (final_path && !aborted && (status == `CHV_OSD_ST_SUCCESS ||
      status == `CHV_OSD_ST_INTERNAL)));

  idle_without_job :
  assert property (@(posedge clk) !checking || in_job || (state == OUT_IDLE && result_idle));

  idle_before_phase_end :
  assert property (@(posedge clk) !checking || !in_job || phase == PH_OUT || phase == PH_IDLE ||
      (state == OUT_IDLE && result_idle && !loaded));

  final_states :
  assert property (@(posedge clk) !checking || !in_job || phase != PH_OUT || loaded ||
      (result_idle && (final_path ? (state == OUT_XPASS || state == OUT_ZERO ||
      state == OUT_HEAD0) : state == OUT_HEAD0)));

  sending_after_load :
  assert property (@(posedge clk) !checking || !in_job || !loaded || (sending && dut.busy_reg));

  // result beats in flight
  wire corr = (status == `CHV_OSD_ST_SUCCESS) || (status == `CHV_OSD_ST_UNCOVERED) ||
      (status == `CHV_OSD_ST_UNSOLVABLE) || (status == `CHV_OSD_ST_INTERNAL);
  wire in_result = in_job && loaded;
  wire [COUNT_W-1:0] total = corr ? COUNT_W'(code_words) + 8'd2 : 8'd2;
  wire [COUNT_W-1:0] reads = !corr ? 8'd0 : dut.rd_left_reg ? COUNT_W'(dut.rd_word_reg) :
      COUNT_W'(code_words);
  wire [COUNT_W-1:0] next_index = beat + {7'd0, dut.m_valid_reg};
  wire queue_last_first = dut.queue_rd_reg ? dut.queue_last_reg[1] : dut.queue_last_reg[0];
  wire queue_last_second = dut.queue_rd_reg ? dut.queue_last_reg[0] : dut.queue_last_reg[1];

  beat_in_packet :
  assert property (@(posedge clk) !checking || (in_result ? beat < total : beat == '0));

  valid_through_result :
  assert property (@(posedge clk) !checking || !in_result || m_axis_tvalid);

  items_in_flight :
  assert property (@(posedge clk) !checking || !in_result || beat + {7'd0, dut.m_valid_reg} +
      {6'd0, dut.queue_count_reg} + {7'd0, dut.rd_wait_reg} == reads + 8'd2);

  queue_pointers :
  assert property (@(posedge clk) !checking || (dut.queue_count_reg <= 2'd2 &&
      dut.queue_wr_reg == (dut.queue_rd_reg ^ dut.queue_count_reg[0])));

  reads_only_with_correction :
  assert property (@(posedge clk) !checking || !in_result || corr || (!dut.rd_left_reg &&
      !dut.rd_wait_reg));

  read_word_in_range :
  assert property (@(posedge clk) !checking || !in_result || !dut.rd_left_reg ||
      COUNT_W'(dut.rd_word_reg) < COUNT_W'(code_words));

  clear_over_in_result :
  assert property (@(posedge clk) !checking || !in_result || !corr || dut.clr_state_reg == 1'b0);

  last_flag_out :
  assert property (@(posedge clk) !checking || !in_result ||
      m_axis_tlast == (beat == total - 8'd1));

  last_flag_queue_first :
  assert property (@(posedge clk) !checking || !in_result || dut.queue_count_reg == 2'd0 ||
      queue_last_first == (next_index == total - 8'd1));

  last_flag_queue_second :
  assert property (@(posedge clk) !checking || !in_result || dut.queue_count_reg != 2'd2 ||
      queue_last_second == (next_index + 8'd1 == total - 8'd1));

  last_flag_read :
  assert property (@(posedge clk) !checking || !in_result || !dut.rd_wait_reg ||
      dut.rd_wait_last_reg == (next_index + {6'd0, dut.queue_count_reg} == total - 8'd1));

  correction_flag_kept :
  assert property (@(posedge clk) !checking || !in_result || beat == '0 || correction == corr);

  header_register :
  assert property (@(posedge clk) !checking || !in_result || beat != '0 || (
      head_status == status && m_axis_tdata[`CHV_OSD_RES0_CORR] == corr));

  user_kept :
  assert property (@(posedge clk) !checking || !in_result || dut.m_user_reg == held_tag);

  abort_counted_with_result :
  assert property (@(posedge clk) !checking || !in_job || !aborted || (in_result &&
      abort_count <= result_count && result_count <= abort_count + 8'd1 && status == `CHV_OSD_ST_ABORTED &&
      expected_status == `CHV_OSD_ST_ABORTED));

  counters_idle :
  assert property (@(posedge clk) !checking || !in_job || ((aborted || abort_count == '0) &&
      (loaded || result_count == '0)));

  rejected_counted_with_result :
  assert property (@(posedge clk) !checking || !in_job || !held_rejected ||
      job_count == result_count);

  result_paced :
  assert property (@(posedge clk) !checking || !in_result || result_count <= beat + 8'd1);

`ifndef CHV_OSD_FORMAL_STATE_ONLY
  // final check, every cycle of the pass spends one of the potential below, and a column's
  // own W_j + 2 pays for its walk
  wire [7:0] rot_left = 8'(C_MAX) - 8'(dut.rot_count_reg);
  wire [15:0] span_start_first = dut.u_walk.span_rd_reg ?
      dut.u_walk.span_start_reg[1] : dut.u_walk.span_start_reg[0];
  wire [15:0] span_end_first = dut.u_walk.span_rd_reg ?
      dut.u_walk.span_end_reg[1] : dut.u_walk.span_end_reg[0];
  wire [15:0] span_start_second = dut.u_walk.span_rd_reg ?
      dut.u_walk.span_start_reg[0] : dut.u_walk.span_start_reg[1];
  wire [15:0] span_end_second = dut.u_walk.span_rd_reg ?
      dut.u_walk.span_end_reg[0] : dut.u_walk.span_end_reg[1];
  wire [15:0] span_weight_first = span_end_first - span_start_first;
  wire [15:0] span_weight_second = span_end_second - span_start_second;
  wire [7:0] span_words_first = (span_weight_first == 16'd0) ? 8'd0 :
      8'(((span_end_first - 16'd1) >> 2) - (span_start_first >> 2) + 16'd1);
  wire [7:0] span_words_second = (span_weight_second == 16'd0) ? 8'd0 :
      8'(((span_end_second - 16'd1) >> 2) - (span_start_second >> 2) + 16'd1);
  wire [7:0] span_cost = (dut.u_walk.span_count_reg != 2'd0 ? span_words_first + 8'd1 : 8'd0) +
      (dut.u_walk.span_count_reg == 2'd2 ? span_words_second + 8'd1 : 8'd0);
  wire [7:0] word_cost = dut.u_walk.col_active_reg ?
      8'(dut.u_walk.word_last_reg) - 8'(dut.u_walk.word_cur_reg) + 8'd1 : 8'd0;
  wire walk_pending = rot_left != 8'd0 || dut.xtest_valid_reg || dut.col_count_reg != '0 ||
      dut.u_walk.ptr_wait_reg || dut.u_walk.span_count_reg != 2'd0 || dut.u_walk.col_active_reg;
  wire [7:0] tail_cost = (walk_pending || dut.u_walk.apply_valid_reg) ? 8'd4 :
      (dut.u_walk.tog_valid_reg != '0) ? 8'd3 : 8'd2;
  wire [7:0] potential = (state == OUT_ZERO) ? 8'd1 : 8'd4 * rot_left +
      8'd3 * 8'(dut.xtest_valid_reg) + 8'd2 * 8'(dut.col_count_reg) + 8'(dut.u_walk.ptr_wait_reg) +
      span_cost + word_cost + tail_cost;

  final_pass_states :
  assert property (@(posedge clk) !checking || !final_window || ((state == OUT_XPASS ||
      state == OUT_ZERO) && final_slack >= $signed(potential) && final_slack <= 8'sd100));

  final_pass_flushed :
  assert property (@(posedge clk) !checking || state == OUT_XPASS || (
      !dut.xtest_valid_reg && dut.col_count_reg == '0 && !dut.u_walk.ptr_wait_reg &&
      dut.u_walk.span_count_reg == 2'd0 && !dut.u_walk.col_active_reg &&
      !dut.u_walk.apply_valid_reg && dut.u_walk.tog_valid_reg == '0 &&
      (state != OUT_ZERO || dut.rot_count_reg == C_MAX)));

  final_pass_columns :
  assert property (@(posedge clk) !checking || (dut.rot_count_reg <= C_MAX &&
      8'(dut.col_count_reg) + 8'(dut.xtest_valid_reg) <= 8'(dut.rot_count_reg) &&
      {1'b0, dut.u_walk.span_count_reg} + {2'b00, dut.u_walk.ptr_wait_reg} <= 3'd2 &&
      (!dut.xtest_valid_reg || dut.rot_count_reg != '0) &&
      dut.col_wr_reg == dut.col_rd_reg + dut.col_count_reg[3:0] &&
      dut.u_walk.span_wr_reg == (dut.u_walk.span_rd_reg ^ dut.u_walk.span_count_reg[0])));

  final_pass_spans :
  assert property (@(posedge clk) !checking || state != OUT_XPASS || (
      (dut.u_walk.span_count_reg == 2'd0 || (span_start_first <= span_end_first &&
      span_end_first <= `CHV_OSD_E_MAX && span_weight_first <= `CHV_OSD_COL_WEIGHT_MAX)) &&
      (dut.u_walk.span_count_reg != 2'd2 || (span_start_second <= span_end_second &&
      span_end_second <= `CHV_OSD_E_MAX && span_weight_second <= `CHV_OSD_COL_WEIGHT_MAX)) &&
      (!dut.u_walk.col_active_reg || (dut.u_walk.word_cur_reg <= dut.u_walk.word_last_reg &&
      8'(dut.u_walk.word_last_reg) - 8'(dut.u_walk.word_cur_reg) < 8'd5))));

  final_check_bound :
  assert property (@(posedge clk) !checking || !final_window || final_slack_now >= 0);

`endif

  // one header and one result per take
  header_once_per_take :
  assert property (@(posedge clk) !checking || !header_load || job_take || (in_job && !loaded));

  header_with_idle_port :
  assert property (@(posedge clk) !checking || !header_load || !m_axis_tvalid);

  result_of_loaded_job :
  assert property (@(posedge clk) !checking || !result_done || (in_job && loaded));

  beats_inside_job :
  assert property (@(posedge clk) !checking || !m_axis_tvalid || (in_job && loaded));

  // the taken job's tag, status and length
  tag_on_every_beat :
  assert property (@(posedge clk) !checking || !m_axis_tvalid || m_axis_tuser == held_tag);

  tag_in_header :
  assert property (@(posedge clk) !checking || !m_axis_tvalid || beat != '0 ||
      m_axis_tdata[`CHV_OSD_RES0_TAG_LSB+:TAG_W] == held_tag);

  status_of_job :
  assert property (@(posedge clk) !checking || !m_axis_tvalid || beat != '0 ||
      head_status == expected_status || (final_path && !aborted &&
      (head_status == `CHV_OSD_ST_SUCCESS || head_status == `CHV_OSD_ST_INTERNAL)));

  header_not_last :
  assert property (@(posedge clk) !checking || !m_axis_tvalid || beat != '0 || !m_axis_tlast);

  packet_length :
  assert property (@(posedge clk) !checking || !m_axis_tvalid || beat == '0 ||
      m_axis_tlast == (beat == (correction ? COUNT_W'(code_words) + 8'd1 : 8'd1)));

  // phase bounds

  failure_header_next :
  assert property (@(posedge clk) !checking || final_path || final_count == '0);

  result_bound :
  assert property (@(posedge clk) !checking || !in_job ||
      result_now <= COUNT_W'(code_words) + COUNT_W'(`CHV_OSD_BOUND_RESULT));

  rejected_bound :
  assert property (@(posedge clk) !checking || !in_job || !held_rejected ||
      job_now <= COUNT_W'(`CHV_OSD_BOUND_REJECTED));

  abort_bound :
  assert property (@(posedge clk) !checking || !in_job ||
      abort_now <= COUNT_W'(`CHV_OSD_BOUND_ABORT));

  // reachability
  success_done_cover :
  cover property (@(posedge clk) checking && result_done && correction &&
      result_status == `CHV_OSD_ST_SUCCESS && code_words == 8'd2);

  abort_in_xpass_cover :
  cover property (@(posedge clk) checking && core_abort && dut.state_reg == 3'd1);

  backpressure_cover :
  cover property (@(posedge clk) checking && result_done && stalled && correction);

endmodule

`default_nettype wire
