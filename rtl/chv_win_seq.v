`include "chv_win_defs.vh"

module chv_win_seq (
    input wire clk,
    input wire rst_n,

    // settings and stream control
    input  wire [      `CHV_WIN_M_W-1:0] cfg_m,
    input  wire [      `CHV_WIN_W_W-1:0] cfg_w,
    input  wire [      `CHV_WIN_W_W-1:0] cfg_c,
    input  wire                          cfg_ref_mode,
    input  wire [`CHV_WIN_TIMEOUT_W-1:0] cfg_timeout,
    input  wire                          stream_start,
    input  wire                          stop_req,
    output wire [  `CHV_WIN_STATE_W-1:0] seq_state,
    output wire [  `CHV_WIN_ROUND_W-1:0] t0,
    output wire [    `CHV_WIN_TAG_W-1:0] next_tag,
    output wire                          job_outstanding,

    // rounds
    input wire [`CHV_WIN_ROUND_W-1:0] rounds_done,
    input wire                        last_received,
    input wire [  `CHV_WIN_SLOTS-1:0] slot_bad,

    // submit
    output wire                      sub_req,
    output wire                      sub_abort,
    output wire [`CHV_WIN_TAG_W-1:0] sub_tag,
    input  wire                      sub_ready,
    input  wire                      sub_done,
    input  wire                      sub_okay,

    // build
    output wire                       build_start,
    output wire [`CHV_WIN_SLOT_W-1:0] build_slot,
    output wire [   `CHV_WIN_W_W-1:0] build_real,
    output wire [   `CHV_WIN_W_W-1:0] build_capture,
    output wire                       build_ref_only,
    output wire [ `CHV_WIN_TAG_W-1:0] build_tag,
    output wire [`CHV_WIN_BITS_W-1:0] build_bits,
    input  wire                       build_ready,
    input  wire                       build_done,
    output wire                       job_dead,

    // result
    output wire                             job_live,
    output wire [       `CHV_WIN_TAG_W-1:0] job_tag,
    output wire [         `CHV_WIN_W_W-1:0] job_commit,
    input  wire                             header_accept,
    input  wire                             res_header,
    input  wire                             res_done,
    input  wire                             res_corrected,
    input  wire [     `CHV_WIN_CAUSE_W-1:0] res_cause,
    input  wire [`CHV_WIN_RES_STATUS_W-1:0] res_status,
    input  wire [       `CHV_WIN_ERR_W-1:0] res_err,
    input  wire [      `CHV_WIN_ITER_W-1:0] res_iter,
    input  wire [    `CHV_WIN_TRIALS_W-1:0] res_trials,
    input  wire [    `CHV_WIN_BEST_U_W-1:0] res_best_u,
    input  wire                             res_stale,
    input  wire [       `CHV_WIN_TAG_W-1:0] res_stale_tag,

    // commit
    output wire                             cmt_req,
    output wire                             cmt_header_only,
    output wire                             cmt_corrected,
    output wire [       `CHV_WIN_TAG_W-1:0] cmt_tag,
    output wire [`CHV_WIN_RES_STATUS_W-1:0] cmt_status,
    output wire [     `CHV_WIN_CAUSE_W-1:0] cmt_cause,
    output wire                             cmt_bad,
    output wire                             cmt_final,
    output wire                             cmt_stop,
    output wire [       `CHV_WIN_ERR_W-1:0] cmt_err,
    output wire [      `CHV_WIN_ITER_W-1:0] cmt_iter,
    output wire [    `CHV_WIN_TRIALS_W-1:0] cmt_trials,
    output wire [     `CHV_WIN_ROUND_W-1:0] cmt_round,
    output wire [         `CHV_WIN_W_W-1:0] cmt_count,
    output wire [    `CHV_WIN_BEST_U_W-1:0] cmt_best_u,
    output wire                             ref_load,
    input  wire                             cmt_done
);

  localparam ROUND_W = `CHV_WIN_ROUND_W;
  localparam W_W = `CHV_WIN_W_W;
  localparam TAG_W = `CHV_WIN_TAG_W;
  localparam SLOTS = `CHV_WIN_SLOTS;
  localparam SLOT_W = `CHV_WIN_SLOT_W;
  localparam W_MAX = `CHV_WIN_W_MAX;
  localparam TIMER_W = `CHV_WIN_TIMEOUT_W + 8;
  // Three parked tags and the latest window's own packet make the four packets
  // that may wait behind a presented one.
  localparam BITS_W = `CHV_WIN_BITS_W;
  localparam HELD = 4;
  localparam HELD_W = 2;
  localparam HELD_LIMIT = 3;

  // window phases
  localparam PHASE_W = 4;
  localparam [PHASE_W-1:0] PH_WAIT = 4'd0;
  localparam [PHASE_W-1:0] PH_REF = 4'd1;
  localparam [PHASE_W-1:0] PH_REF_LOAD = 4'd2;
  localparam [PHASE_W-1:0] PH_SUBMIT = 4'd3;
  localparam [PHASE_W-1:0] PH_JOB = 4'd4;
  localparam [PHASE_W-1:0] PH_RESULT = 4'd5;
  localparam [PHASE_W-1:0] PH_ABORT = 4'd6;
  localparam [PHASE_W-1:0] PH_STOP_ABORT = 4'd7;
  localparam [PHASE_W-1:0] PH_STOP_WAIT = 4'd8;
  localparam [PHASE_W-1:0] PH_DECIDE = 4'd9;
  localparam [PHASE_W-1:0] PH_COMMIT = 4'd10;

  // stream
  reg [`CHV_WIN_STATE_W-1:0] state_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg [ROUND_W-1:0] t0_reg;
  reg [TAG_W-1:0] counter_reg;
  reg ref_pending_reg;
  reg ref_bad_reg;
  reg first_window_reg;
  reg stop_pending_reg;
  reg stale_seen_reg;

  // window
  reg [SLOT_W-1:0] win_slot_reg;
  reg [W_W-1:0] win_commit_reg;
  reg [W_W-1:0] win_real_reg;
  reg win_final_reg;
  reg [TAG_W-1:0] win_tag_reg;
  reg [BITS_W-1:0] win_bits_reg;
  reg [BITS_W-1:0] stream_bits_reg;
  reg win_first_reg;
  reg win_bad_reg;
  reg header_taken_reg;
  reg cur_dead_reg;
  reg packet_pending_reg;

  // tags of dead packets that wait behind a presented one
  reg [HELD*TAG_W-1:0] held_tags_reg;
  reg [HELD*BITS_W-1:0] held_bits_reg;
  reg [HELD_W-1:0] held_read_reg;
  reg [HELD_W-1:0] held_write_reg;
  reg [HELD_W:0] held_count_reg;
  reg build_current_reg;

  // timer
  reg [TIMER_W-1:0] timer_reg;
  reg timer_hit_reg;

  // outputs to submit, build and commit
  reg sub_req_reg;
  reg sub_abort_reg;
  reg build_start_reg;
  reg [SLOT_W-1:0] build_slot_reg;
  reg [W_W-1:0] build_real_reg;
  reg [W_W-1:0] build_capture_reg;
  reg build_ref_only_reg;
  reg [TAG_W-1:0] build_tag_reg;
  reg [BITS_W-1:0] build_bits_reg;
  reg ref_load_reg;
  reg cmt_req_reg;
  reg cmt_header_only_reg;
  reg cmt_corrected_reg;
  reg [TAG_W-1:0] cmt_tag_reg;
  reg [`CHV_WIN_RES_STATUS_W-1:0] cmt_status_reg;
  reg [`CHV_WIN_CAUSE_W-1:0] cmt_cause_reg;
  reg cmt_bad_reg;
  reg cmt_final_reg;
  reg cmt_stop_reg;
  reg [`CHV_WIN_ERR_W-1:0] cmt_err_reg;
  reg [`CHV_WIN_ITER_W-1:0] cmt_iter_reg;
  reg [`CHV_WIN_TRIALS_W-1:0] cmt_trials_reg;
  reg [ROUND_W-1:0] cmt_round_reg;
  reg [W_W-1:0] cmt_count_reg;
  reg [`CHV_WIN_BEST_U_W-1:0] cmt_best_u_reg;

  wire running = (state_reg == `CHV_WIN_STATE_RUN);
  wire stop_now = stop_req & running;

  // Rounds in the ring past t0, from registered copies, so that the formation
  // does not follow the 32-bit difference in its own cycle. Rounds only arrive,
  // so a copy one cycle old gives a window that was already formable. A copy
  // taken as t0 moved is stale and waits one more cycle.
  reg [ROUND_W-1:0] avail_reg;
  reg last_reg;
  reg t0_moved_reg;

  wire avail_full = (avail_reg >= {{(ROUND_W - W_W) {1'b0}}, cfg_w});
  wire avail_over = (avail_reg > {{(ROUND_W - W_W) {1'b0}}, cfg_w});
  wire avail_none = (avail_reg == {ROUND_W{1'b0}});
  wire final_window = last_reg & ~avail_over;
  wire [W_W-1:0] final_count = avail_reg[W_W-1:0];

  wire in_wait = (phase_reg == PH_WAIT) & running & ~t0_moved_reg;
  // while the reference round is pending rounds_done is 0 or 1
  wire ref_arrived = ref_pending_reg & rounds_done[0];
  wire ref_start = in_wait & ~stop_req & ref_arrived;
  wire [ROUND_W-1:0] t0_now = ref_arrived ? {{(ROUND_W - 1) {1'b0}}, 1'b1} : t0_reg;
  wire empty_end = ~ref_pending_reg & last_reg & avail_none;
  wire held_full = (held_count_reg == HELD_LIMIT);
  wire held_any = (held_count_reg != {(HELD_W + 1) {1'b0}});
  wire form = in_wait & ~ref_pending_reg & ~empty_end & (avail_full | last_reg) & sub_ready &
      ~(packet_pending_reg & held_full) & ~stop_req;

  // Packets go out in window order. A window formed while the previous window's
  // packet has not started parks that packet's tag, because the decoder takes a
  // presented packet only after the next submit, and waiting for it would hang.
  wire build_free = build_ready & ~build_start_reg & ~ref_start & (phase_reg != PH_REF) &
      (phase_reg != PH_REF_LOAD);
  wire held_start = held_any & build_free;
  wire packet_start = packet_pending_reg & ~held_any & build_free;
  wire held_push = form & packet_pending_reg & ~packet_start;
  wire [TAG_W-1:0] held_head = held_tags_reg[held_read_reg*TAG_W+:TAG_W];
  wire [BITS_W-1:0] held_head_bits = held_bits_reg[held_read_reg*BITS_W+:BITS_W];

  // timer, hit in cycle s + 256 T where s is the response cycle before sub_done
  wire [TIMER_W-1:0] timer_last = {cfg_timeout, 8'h00} - 1'b1;
  wire timer_start = sub_done;

  // job state
  wire job_waiting = (phase_reg == PH_JOB) & ~header_taken_reg & ~res_header;
  wire submit_live = (phase_reg == PH_SUBMIT) & sub_done & sub_okay & ~sub_abort_reg & ~stop_pending_reg;
  wire timeout_now = job_waiting & timer_hit_reg;

  assign job_live = (job_waiting & ~timer_hit_reg | submit_live) & ~stop_now;
  assign job_outstanding = (phase_reg == PH_JOB) & ~header_taken_reg;

  // bad flag over the real rounds of the window
  wire [2*SLOTS-1:0] bad_twice = {slot_bad, slot_bad};
  wire [W_MAX-1:0] bad_rotated = bad_twice[{1'b0, win_slot_reg}+:W_MAX];
  reg [W_MAX-1:0] real_mask;
  integer r;

  always @* begin
    for (r = 0; r < W_MAX; r = r + 1) begin
      real_mask[r] = (r < win_real_reg);
    end
  end

  // A stale packet ends the wait after a stop-abort only if it ended after cycle
  // p, so that a rejection drained before the job was outstanding does not count.
  wire stale_match = res_stale & (res_stale_tag == win_tag_reg) &
      (state_reg == `CHV_WIN_STATE_STOP);

  // decision inputs, latched into the commit fields
  reg decide;
  reg decide_stop;
  reg decide_empty;
  reg decide_header;
  reg [`CHV_WIN_CAUSE_W-1:0] decide_cause;

  always @* begin
    decide = 1'b0;
    decide_stop = 1'b0;
    decide_empty = 1'b0;
    decide_header = 1'b0;
    decide_cause = `CHV_WIN_CAUSE_NONE;
    case (phase_reg)
      PH_WAIT: begin
        if (stop_now) begin
          decide_stop = 1'b1;
        end else if (in_wait && empty_end) begin
          decide_empty = 1'b1;
        end
      end
      PH_REF, PH_REF_LOAD: begin
        if (stop_now) begin
          decide_stop = 1'b1;
        end
      end
      PH_SUBMIT: begin
        if (sub_done && !sub_okay) begin
          if (stop_pending_reg || stop_now) begin
            decide_stop = 1'b1;
          end else begin
            decide = 1'b1;
            decide_cause = `CHV_WIN_CAUSE_SUBMIT_ERROR;
          end
        end
      end
      PH_RESULT: begin
        if (res_done) begin
          decide = 1'b1;
          decide_header = 1'b1;
          decide_cause = res_cause;
        end
      end
      PH_ABORT: begin
        if (sub_done) begin
          decide = 1'b1;
          decide_cause = `CHV_WIN_CAUSE_TIMEOUT;
        end
      end
      PH_STOP_WAIT: begin
        if (stale_seen_reg || stale_match || timer_hit_reg) begin
          decide_stop = 1'b1;
        end
      end
      PH_COMMIT: begin
        if (cmt_done && !cmt_stop_reg && (stop_pending_reg || stop_now)) begin
          decide_stop = 1'b1;
        end
      end
      default: begin
        decide = 1'b0;
      end
    endcase
  end

  // stream state and phases
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= `CHV_WIN_STATE_IDLE;
      phase_reg <= PH_WAIT;
      t0_reg <= {ROUND_W{1'b0}};
      counter_reg <= {TAG_W{1'b0}};
      ref_pending_reg <= 1'b0;
      ref_bad_reg <= 1'b0;
      first_window_reg <= 1'b0;
      stop_pending_reg <= 1'b0;
      stale_seen_reg <= 1'b0;
      header_taken_reg <= 1'b0;
      cur_dead_reg <= 1'b1;
      packet_pending_reg <= 1'b0;
      build_current_reg <= 1'b0;
      sub_req_reg <= 1'b0;
      sub_abort_reg <= 1'b0;
      build_start_reg <= 1'b0;
      ref_load_reg <= 1'b0;
      cmt_req_reg <= 1'b0;
    end else begin
      sub_req_reg <= 1'b0;
      build_start_reg <= 1'b0;
      ref_load_reg <= 1'b0;
      cmt_req_reg <= 1'b0;

      // t0 moves at the end of the decision and reference cycles
      if (cmt_req_reg) begin
        t0_reg <= t0_reg + {{(ROUND_W - W_W) {1'b0}}, cmt_count_reg};
      end

      if (stop_now) begin
        state_reg <= `CHV_WIN_STATE_STOP;
        stop_pending_reg <= 1'b1;
      end

      if (res_header) begin
        header_taken_reg <= 1'b1;
      end
      if (header_accept) begin
        cur_dead_reg <= 1'b1;
      end
      if (stale_match) begin
        stale_seen_reg <= 1'b1;
      end

      case (phase_reg)
        PH_WAIT: begin
          if (ref_start) begin
            ref_pending_reg <= 1'b0;
            t0_reg <= {{(ROUND_W - 1) {1'b0}}, 1'b1};
            if (slot_bad[0]) begin
              // a bad reference round leaves the reference at zero
              ref_bad_reg <= 1'b1;
            end else begin
              build_start_reg <= 1'b1;
              phase_reg <= PH_REF;
            end
          end else if (form) begin
            counter_reg <= counter_reg + 1'b1;
            first_window_reg <= 1'b0;
            header_taken_reg <= 1'b0;
            cur_dead_reg <= 1'b0;
            build_current_reg <= 1'b0;
            stale_seen_reg <= 1'b0;
            sub_abort_reg <= 1'b0;
            phase_reg <= PH_SUBMIT;
          end
        end
        PH_REF: begin
          if (build_done) begin
            phase_reg <= PH_REF_LOAD;
            ref_load_reg <= 1'b1;
          end
        end
        PH_REF_LOAD: begin
          phase_reg <= PH_WAIT;
        end
        PH_SUBMIT: begin
          if (sub_done) begin
            if (!sub_okay) begin
              cur_dead_reg <= 1'b1;
            end else if (stop_pending_reg || stop_now) begin
              cur_dead_reg <= 1'b1;
              packet_pending_reg <= 1'b1;
              sub_req_reg <= 1'b1;
              sub_abort_reg <= 1'b1;
              phase_reg <= PH_STOP_ABORT;
            end else begin
              packet_pending_reg <= 1'b1;
              phase_reg <= PH_JOB;
            end
          end
        end
        PH_JOB: begin
          if (header_taken_reg || res_header) begin
            cur_dead_reg <= 1'b1;
            phase_reg <= PH_RESULT;
          end else if (stop_now) begin
            cur_dead_reg <= 1'b1;
            sub_req_reg <= 1'b1;
            sub_abort_reg <= 1'b1;
            phase_reg <= PH_STOP_ABORT;
          end else if (timeout_now) begin
            cur_dead_reg <= 1'b1;
            sub_req_reg <= 1'b1;
            sub_abort_reg <= 1'b1;
            phase_reg <= PH_ABORT;
          end
        end
        PH_STOP_ABORT: begin
          if (sub_done) begin
            phase_reg <= PH_STOP_WAIT;
          end
        end
        default: begin
          if (phase_reg == PH_DECIDE) begin
            phase_reg <= PH_COMMIT;
          end
          if (phase_reg == PH_COMMIT && cmt_done) begin
            if (cmt_stop_reg || (cmt_final_reg && !stop_pending_reg && !stop_now)) begin
              state_reg <= `CHV_WIN_STATE_IDLE;
              stop_pending_reg <= 1'b0;
              phase_reg <= PH_WAIT;
            end else if (!stop_pending_reg && !stop_now) begin
              phase_reg <= PH_WAIT;
            end
          end
        end
      endcase

      // the packet of a submitted job goes out once the build is free
      if (packet_start) begin
        packet_pending_reg <= 1'b0;
        build_start_reg <= 1'b1;
        build_current_reg <= 1'b1;
      end
      if (held_start) begin
        build_start_reg   <= 1'b1;
        build_current_reg <= 1'b0;
      end
      if (held_push) begin
        packet_pending_reg <= 1'b0;
      end

      if (decide || decide_stop || decide_empty) begin
        cmt_req_reg <= 1'b1;
        phase_reg   <= PH_DECIDE;
      end

      if (stream_start) begin
        state_reg <= `CHV_WIN_STATE_RUN;
        phase_reg <= PH_WAIT;
        t0_reg <= {ROUND_W{1'b0}};
        ref_pending_reg <= cfg_ref_mode;
        ref_bad_reg <= 1'b0;
        first_window_reg <= 1'b1;
        stop_pending_reg <= 1'b0;
        stale_seen_reg <= 1'b0;
        cur_dead_reg <= 1'b1;
        build_current_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      avail_reg <= {ROUND_W{1'b0}};
      last_reg <= 1'b0;
      t0_moved_reg <= 1'b1;
    end else begin
      avail_reg <= rounds_done - t0_reg;
      last_reg <= last_received;
      t0_moved_reg <= cmt_req_reg | ref_start | stream_start;
    end
  end

  // parked tags, first in first out
  always @(posedge clk) begin
    if (!rst_n) begin
      held_read_reg  <= {HELD_W{1'b0}};
      held_write_reg <= {HELD_W{1'b0}};
      held_count_reg <= {(HELD_W + 1) {1'b0}};
    end else begin
      if (held_push) begin
        held_write_reg <= held_write_reg + 1'b1;
      end
      if (held_start) begin
        held_read_reg <= held_read_reg + 1'b1;
      end
      held_count_reg <= held_count_reg + {{HELD_W{1'b0}}, held_push} - {{HELD_W{1'b0}}, held_start};
    end
  end

  always @(posedge clk) begin
    if (held_push) begin
      held_tags_reg[held_write_reg*TAG_W+:TAG_W]   <= win_tag_reg;
      held_bits_reg[held_write_reg*BITS_W+:BITS_W] <= win_bits_reg;
    end
  end

  // window parameters, latched at formation
  always @(posedge clk) begin
    if (!rst_n) begin
      win_slot_reg <= {SLOT_W{1'b0}};
      win_commit_reg <= {W_W{1'b0}};
      win_real_reg <= {W_W{1'b0}};
      win_final_reg <= 1'b0;
      win_tag_reg <= {TAG_W{1'b0}};
      win_bits_reg <= {BITS_W{1'b0}};
      stream_bits_reg <= {BITS_W{1'b0}};
      win_first_reg <= 1'b0;
      win_bad_reg <= 1'b0;
    end else begin
      // W m of the stream, for the packet's bit count even after the settings change
      stream_bits_reg <= cfg_w * cfg_m;
      if (form) begin
        win_slot_reg <= t0_reg[SLOT_W-1:0];
        win_commit_reg <= final_window ? final_count : cfg_c;
        win_real_reg <= final_window ? final_count : cfg_w;
        win_final_reg <= final_window;
        win_tag_reg <= counter_reg;
        win_bits_reg <= stream_bits_reg;
        win_first_reg <= first_window_reg;
      end
      if (phase_reg == PH_SUBMIT) begin
        win_bad_reg <= |(bad_rotated & real_mask) | (win_first_reg & ref_bad_reg);
      end
    end
  end

  // result timer, from the submit's or the abort's response
  always @(posedge clk) begin
    if (!rst_n) begin
      timer_reg <= {TIMER_W{1'b0}};
      timer_hit_reg <= 1'b0;
    end else if (timer_start) begin
      timer_reg <= {{(TIMER_W - 2) {1'b0}}, 2'd2};
      timer_hit_reg <= 1'b0;
    end else begin
      timer_reg <= timer_reg + 1'b1;
      timer_hit_reg <= (timer_reg == timer_last);
    end
  end

  // build request fields, loaded with each build start
  always @(posedge clk) begin
    if (!rst_n) begin
      build_slot_reg <= {SLOT_W{1'b0}};
      build_real_reg <= {W_W{1'b0}};
      build_capture_reg <= {W_W{1'b0}};
      build_ref_only_reg <= 1'b0;
      build_tag_reg <= {TAG_W{1'b0}};
      build_bits_reg <= {BITS_W{1'b0}};
    end else if (ref_start) begin
      build_slot_reg <= t0_reg[SLOT_W-1:0];
      build_real_reg <= {{(W_W - 1) {1'b0}}, 1'b1};
      build_capture_reg <= {W_W{1'b0}};
      build_ref_only_reg <= 1'b1;
      build_tag_reg <= counter_reg;
      build_bits_reg <= stream_bits_reg;
    end else if (held_start) begin
      build_tag_reg <= held_head;
      build_bits_reg <= held_head_bits;
      build_ref_only_reg <= 1'b0;
    end else if (packet_start) begin
      build_slot_reg <= win_slot_reg;
      build_real_reg <= win_real_reg;
      build_capture_reg <= win_commit_reg - 1'b1;
      build_ref_only_reg <= 1'b0;
      build_tag_reg <= win_tag_reg;
      build_bits_reg <= win_bits_reg;
    end
  end

  // commit fields, held from cmt_req to cmt_done
  always @(posedge clk) begin
    if (!rst_n) begin
      cmt_header_only_reg <= 1'b0;
      cmt_corrected_reg <= 1'b0;
      cmt_tag_reg <= {TAG_W{1'b0}};
      cmt_status_reg <= `CHV_WIN_DEC_NONE;
      cmt_cause_reg <= `CHV_WIN_CAUSE_NONE;
      cmt_bad_reg <= 1'b0;
      cmt_final_reg <= 1'b0;
      cmt_stop_reg <= 1'b0;
      cmt_err_reg <= {`CHV_WIN_ERR_W{1'b0}};
      cmt_iter_reg <= {`CHV_WIN_ITER_W{1'b0}};
      cmt_trials_reg <= {`CHV_WIN_TRIALS_W{1'b0}};
      cmt_round_reg <= {ROUND_W{1'b0}};
      cmt_count_reg <= {W_W{1'b0}};
      cmt_best_u_reg <= {`CHV_WIN_BEST_U_W{1'b0}};
    end else if (decide_stop || decide_empty) begin
      cmt_header_only_reg <= 1'b1;
      cmt_corrected_reg <= 1'b0;
      cmt_tag_reg <= {TAG_W{1'b0}};
      cmt_status_reg <= `CHV_WIN_DEC_NONE;
      cmt_cause_reg <= `CHV_WIN_CAUSE_NONE;
      cmt_bad_reg <= 1'b0;
      cmt_final_reg <= 1'b1;
      cmt_stop_reg <= decide_stop;
      cmt_err_reg <= {`CHV_WIN_ERR_W{1'b0}};
      cmt_iter_reg <= {`CHV_WIN_ITER_W{1'b0}};
      cmt_trials_reg <= {`CHV_WIN_TRIALS_W{1'b0}};
      cmt_round_reg <= t0_now;
      cmt_count_reg <= {W_W{1'b0}};
      cmt_best_u_reg <= {`CHV_WIN_BEST_U_W{1'b0}};
    end else if (decide) begin
      cmt_header_only_reg <= 1'b0;
      cmt_corrected_reg <= decide_header & res_corrected;
      cmt_tag_reg <= win_tag_reg;
      cmt_status_reg <= decide_header ? res_status : `CHV_WIN_DEC_NONE;
      cmt_cause_reg <= decide_cause;
      cmt_bad_reg <= win_bad_reg;
      cmt_final_reg <= win_final_reg;
      cmt_stop_reg <= 1'b0;
      cmt_err_reg <= decide_header ? res_err : {`CHV_WIN_ERR_W{1'b0}};
      cmt_iter_reg <= decide_header ? res_iter : {`CHV_WIN_ITER_W{1'b0}};
      cmt_trials_reg <= decide_header ? res_trials : {`CHV_WIN_TRIALS_W{1'b0}};
      cmt_round_reg <= t0_reg;
      cmt_count_reg <= win_commit_reg;
      cmt_best_u_reg <= decide_header ? res_best_u : {`CHV_WIN_BEST_U_W{1'b0}};
    end
  end

  // outputs
  // Stopping shows from cycle p. A request that finds the stream idle there, because
  // the final packet ended in the cycle of the STOP write, is dropped.
  assign seq_state = stop_now ? `CHV_WIN_STATE_STOP : state_reg;
  // t0 is 1 from the cycle after the reference round's TLAST, before its load
  assign t0 = t0_now;
  assign next_tag = counter_reg;
  // The submit is requested in the formation cycle itself, so that its write is
  // presented in the next cycle and a stop in that cycle finds it in progress.
  assign sub_req = form | sub_req_reg;
  assign sub_abort = ~form & sub_abort_reg;
  assign sub_tag = form ? counter_reg : win_tag_reg;
  assign build_start = build_start_reg;
  assign build_slot = build_slot_reg;
  assign build_real = build_real_reg;
  assign build_capture = build_capture_reg;
  assign build_ref_only = build_ref_only_reg;
  assign build_tag = build_tag_reg;
  assign build_bits = build_bits_reg;
  // a job is dead from the cycle of its header, timeout or stop, so that the build
  // sends no ring data in the beat it presents next
  assign job_dead = ~build_current_reg | cur_dead_reg | header_accept | timeout_now |
      stop_now & (phase_reg == PH_JOB);
  assign job_tag = win_tag_reg;
  assign job_commit = win_commit_reg;
  assign cmt_req = cmt_req_reg;
  assign cmt_header_only = cmt_header_only_reg;
  assign cmt_corrected = cmt_corrected_reg;
  assign cmt_tag = cmt_tag_reg;
  assign cmt_status = cmt_status_reg;
  assign cmt_cause = cmt_cause_reg;
  assign cmt_bad = cmt_bad_reg;
  assign cmt_final = cmt_final_reg;
  assign cmt_stop = cmt_stop_reg;
  assign cmt_err = cmt_err_reg;
  assign cmt_iter = cmt_iter_reg;
  assign cmt_trials = cmt_trials_reg;
  assign cmt_round = cmt_round_reg;
  assign cmt_count = cmt_count_reg;
  assign cmt_best_u = cmt_best_u_reg;
  assign ref_load = ref_load_reg;

endmodule
