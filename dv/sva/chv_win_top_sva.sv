`default_nettype none
`include "chv_win_defs.vh"

module chv_win_top_sva (
    input wire clk,
    input wire rst_n,

    input wire s_axis_round_tlast,
    input wire s_axis_round_tvalid,
    input wire s_axis_round_tready,

    input wire [31:0] m_axil_awaddr,
    input wire        m_axil_awvalid,
    input wire        m_axil_awready,
    input wire [31:0] m_axil_wdata,
    input wire        m_axil_wvalid,
    input wire        m_axil_wready,
    input wire [ 1:0] m_axil_bresp,
    input wire        m_axil_bvalid,
    input wire        m_axil_bready,

    input wire [                    63:0] m_axis_synd_tdata,
    input wire [`CHV_WIN_SYND_USER_W-1:0] m_axis_synd_tuser,
    input wire                            m_axis_synd_tlast,
    input wire                            m_axis_synd_tvalid,
    input wire                            m_axis_synd_tready,

    input wire [              63:0] s_axis_res_tdata,
    input wire [`CHV_WIN_TAG_W-1:0] s_axis_res_tuser,
    input wire                      s_axis_res_tlast,
    input wire                      s_axis_res_tvalid,
    input wire                      s_axis_res_tready,

    input wire [63:0] m_axis_commit_tdata,
    input wire        m_axis_commit_tlast,
    input wire        m_axis_commit_tvalid,
    input wire        m_axis_commit_tready,

    input wire [        `CHV_WIN_M_W-1:0] cfg_m,
    input wire [        `CHV_WIN_N_W-1:0] cfg_n,
    input wire [        `CHV_WIN_W_W-1:0] cfg_w,
    input wire [     `CHV_WIN_VARS_W-1:0] cfg_vars,
    input wire [                    31:0] cfg_dec_base,
    input wire [  `CHV_WIN_TIMEOUT_W-1:0] cfg_timeout,
    input wire                            stream_start,
    input wire                            stop_req,
    input wire [    `CHV_WIN_STATE_W-1:0] seq_state,
    input wire                            ref_load,
    input wire [    `CHV_WIN_ROUND_W-1:0] rounds_done,
    input wire                            cmt_req,
    input wire                            cmt_header_only,
    input wire                            cmt_final,
    input wire [    `CHV_WIN_ROUND_W-1:0] cmt_round,
    input wire [        `CHV_WIN_W_W-1:0] cmt_count,
    input wire                            build_start,
    input wire                            build_ref_only,
    input wire                            build_done,
    input wire                            ring_wr_en,
    input wire [`CHV_WIN_RING_ADDR_W-1:0] ring_wr_addr
);

  localparam SLOTS = `CHV_WIN_SLOTS;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  logic settled;
  logic reset_edge;

  always @(posedge clk) begin
    settled <= rst_n;
    reset_edge <= !rst_n;
  end

  wire        aw_take = m_axil_awvalid && m_axil_awready;
  wire        w_take = m_axil_wvalid && m_axil_wready;
  wire        b_take = m_axil_bvalid && m_axil_bready;
  wire        synd_take = m_axis_synd_tvalid && m_axis_synd_tready;
  wire        res_take = s_axis_res_tvalid && s_axis_res_tready;
  wire        commit_take = m_axis_commit_tvalid && m_axis_commit_tready;
  wire        commit_end = commit_take && m_axis_commit_tlast;
  wire        submit_addr = m_axil_awaddr == cfg_dec_base + `CHV_WIN_DEC_SUBMIT;
  wire        abort_addr = m_axil_awaddr == cfg_dec_base + `CHV_WIN_DEC_ABORT;
  wire        running = seq_state == `CHV_WIN_STATE_RUN;

  // write bookkeeping on m_axil
  logic       aw_done;
  logic       w_done;
  logic       write_abort;
  logic [7:0] submits;
  logic [7:0] window_tag;
  logic       window_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_done <= 1'b0;
      w_done <= 1'b0;
      submits <= 8'd0;
      window_open <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_done <= 1'b1;
        write_abort <= abort_addr;
      end
      if (w_take) begin
        w_done <= 1'b1;
      end
      if (b_take) begin
        aw_done <= 1'b0;
        w_done  <= 1'b0;
      end
      if (aw_take && submit_addr) begin
        submits <= submits + 8'd1;
        window_tag <= m_axil_wdata[7:0];
        window_open <= 1'b1;
      end
      if (commit_end) begin
        window_open <= 1'b0;
      end
    end
  end

  // position in the result and syndrome streams
  logic res_inside;
  logic synd_inside;
  logic commit_inside;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_inside <= 1'b0;
      synd_inside <= 1'b0;
      commit_inside <= 1'b0;
    end else begin
      if (commit_take) begin
        commit_inside <= !m_axis_commit_tlast;
      end
      if (res_take) begin
        res_inside <= !s_axis_res_tlast;
      end
      if (synd_take) begin
        synd_inside <= !m_axis_synd_tlast;
      end
    end
  end

  // packets owed to the decoder, one per OKAY submit, sent in window order
  logic [7:0] owed_tags                                                    [8];
  logic [2:0] owed_read;
  logic [2:0] owed_write;
  logic [3:0] owed_count;
  logic       synd_shown;

  // a packet's first beat when it is first presented
  wire        synd_new = m_axis_synd_tvalid && !synd_inside && !synd_shown;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_read  <= 3'd0;
      owed_write <= 3'd0;
      owed_count <= 4'd0;
      synd_shown <= 1'b0;
    end else begin
      synd_shown <= m_axis_synd_tvalid && !synd_take;
      if (b_take && !write_abort && m_axil_bresp == 2'b00) begin
        owed_tags[owed_write] <= window_tag;
        owed_write <= owed_write + 3'd1;
      end
      if (synd_new) begin
        owed_read <= owed_read + 3'd1;
      end
      owed_count <= owed_count + 4'(b_take && !write_abort && m_axil_bresp == 2'b00) - 4'(synd_new);
    end
  end

  // the window's result, from the submit's response to the decision
  logic job_submitted;
  logic [63:0] since_submit;
  logic header_taken;
  logic result_seen;
  logic result_inside;
  logic own_beat_sent;
  logic own_packet_sent;
  logic [31:0] own_beats;
  logic [31:0] result_beat;
  logic result_follows;
  logic [31:0] extra_bits;
  logic [31:0] pending;
  wire new_submit = aw_take && submit_addr;

  wire res_first = s_axis_res_tvalid && !res_inside;
  wire presents = job_submitted && !new_submit && !result_seen && res_first && s_axis_res_tuser == window_tag;
  wire abort_starts = m_axil_awvalid && !aw_done && abort_addr && $rose(m_axil_awvalid);
  wire [31:0] correction_beats = (32'(cfg_vars) + 32'd63) / 32'd64;

  // beat index within the window's result, the first beat in the cycle it is presented
  wire [31:0] beat_now = presents ? 32'd0 : result_beat;

  // set bits below N of a correction beat
  logic [6:0] beat_bits;

  always_comb begin
    beat_bits = 7'd0;
    for (int i = 0; i < 64; i++) begin
      if (s_axis_res_tdata[i] && 64 * (beat_now - 32'd2) + 32'(i) < 32'(cfg_vars)) begin
        beat_bits = beat_bits + 7'd1;
      end
    end
  end

  // cycles in which the manager waits on another party
  wire stalled = (m_axil_awvalid && !m_axil_awready) || (m_axil_wvalid && !m_axil_wready) ||
      (m_axis_synd_tvalid && !m_axis_synd_tready) ||
      (m_axis_commit_tvalid && !m_axis_commit_tready);
  wire in_flight = aw_done && w_done;
  wire result_wait = job_submitted && !result_seen && !presents && own_packet_sent && !abort_starts;
  wire result_gap = result_inside && !s_axis_res_tvalid;
  wire excluded = stalled || in_flight || result_wait || result_gap;
  wire early_wait = job_submitted && !result_seen && !presents && !own_beat_sent &&
      !abort_starts && !excluded;

  logic [63:0] cycle;
  logic [63:0] excluded_total;
  logic [63:0] synd_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 64'd0;
      excluded_total <= 64'd0;
      synd_total <= 64'd0;
      job_submitted <= 1'b0;
      result_seen <= 1'b0;
      result_inside <= 1'b0;
      header_taken <= 1'b0;
      own_beat_sent <= 1'b0;
      own_packet_sent <= 1'b0;
      own_beats <= 32'd0;
      extra_bits <= 32'd0;
      pending <= 32'd0;
      since_submit <= 64'd0;
    end else begin
      cycle <= cycle + 64'd1;
      excluded_total <= excluded_total + 64'(excluded) + 64'(early_wait);
      synd_total <= synd_total + 64'(synd_take);
      since_submit <= since_submit + 64'd1;

      if (aw_take && submit_addr) begin
        job_submitted <= 1'b0;
        result_seen <= 1'b0;
        header_taken <= 1'b0;
        own_beat_sent <= 1'b0;
        own_packet_sent <= 1'b0;
        own_beats <= 32'd0;
        extra_bits <= 32'd0;
        pending <= 32'd0;
      end
      if (b_take && !write_abort && m_axil_bresp == 2'b00) begin
        job_submitted <= 1'b1;
        since_submit  <= 64'd1;
      end
      if (stream_start) begin
        job_submitted <= 1'b0;
      end

      // cycles before the first own beat count as waiting only if the result comes first
      if (early_wait) begin
        pending <= pending + 32'd1;
      end
      if (synd_take && m_axis_synd_tuser[7:0] == window_tag && job_submitted && !new_submit) begin
        own_beat_sent <= 1'b1;
        own_beats <= own_beats + 32'd1;
        if (!own_beat_sent) begin
          excluded_total <= excluded_total + 64'(excluded) - 64'(pending);
        end
        if (m_axis_synd_tlast) begin
          own_packet_sent <= 1'b1;
        end
      end

      if (presents) begin
        result_seen   <= 1'b1;
        result_inside <= 1'b1;
        result_beat   <= 32'd0;
      end
      if (result_inside || presents) begin
        if (res_take) begin
          result_beat <= beat_now + 32'd1;
          if (beat_now == 32'd0) begin
            header_taken   <= since_submit < 64'({cfg_timeout, 8'h00});
            result_follows <= s_axis_res_tdata[`CHV_WIN_RES_CORR_BIT];
          end
          if (result_follows && beat_now >= 32'd2 && beat_now < 32'd2 + correction_beats &&
              beat_bits > 7'd1) begin
            extra_bits <= extra_bits + 32'(beat_bits) - 32'd1;
          end
          if (s_axis_res_tlast) begin
            result_inside <= 1'b0;
          end
        end
      end
    end
  end

  // arrival of each round, the cycle after its TLAST, with the running totals then
  logic [63:0] arrival         [SLOTS];
  logic [63:0] arrival_excluded[SLOTS];
  logic [63:0] arrival_synd    [SLOTS];
  logic [63:0] floor_cycle;
  logic [63:0] floor_excluded;
  logic [63:0] floor_synd;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_cycle <= 64'd0;
      floor_excluded <= 64'd0;
      floor_synd <= 64'd0;
    end else begin
      if (settled && rounds_done != $past(rounds_done) && rounds_done != '0) begin
        arrival[(rounds_done-1)%SLOTS] <= cycle;
        arrival_excluded[(rounds_done-1)%SLOTS] <= excluded_total;
        arrival_synd[(rounds_done-1)%SLOTS] <= synd_total;
      end
      if (stream_start || ref_load || commit_end) begin
        floor_cycle <= cycle + 64'd1;
        floor_excluded <= excluded_total + 64'(excluded) + 64'(early_wait);
        floor_synd <= synd_total + 64'(synd_take);
      end
    end
  end

  // the window's span, fixed at its decision
  logic        span_owed;
  logic [63:0] span_start;
  logic [63:0] span_excluded;
  logic [63:0] span_synd;
  logic [31:0] span_w;

  wire  [31:0] last_real = cmt_round + 32'(cmt_final ? cmt_count : cfg_w) - 32'd1;
  wire  [ 5:0] last_slot = last_real[5:0];
  wire         arrival_later = arrival[last_slot] > floor_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      span_owed <= 1'b0;
    end else if (cmt_req) begin
      span_owed <= !cmt_header_only;
      span_w <= 32'(cfg_w);
      span_start <= arrival_later ? arrival[last_slot] : floor_cycle;
      span_excluded <= arrival_later ? arrival_excluded[last_slot] : floor_excluded;
      span_synd <= arrival_later ? arrival_synd[last_slot] : floor_synd;
    end else if (commit_end) begin
      span_owed <= 1'b0;
    end
  end

  wire [63:0] span = cycle - span_start + 64'd1;
  wire [63:0] excluded_in_span = excluded_total + 64'(excluded) + 64'(early_wait) - span_excluded;
  wire [63:0] manager_cycles = span - excluded_in_span;
  wire [63:0] older_beats = synd_total + 64'(synd_take) - span_synd - 64'(own_beats) -
      64'(synd_take && m_axis_synd_tuser[7:0] == window_tag && job_submitted && !new_submit);
  wire [63:0] round_beats = (64'(cfg_m) + 64'd63) / 64'd64;
  wire [63:0] frame_beats = (64'(cfg_n) + 64'd63) / 64'd64;
  wire [63:0] bound = 64'(span_w) * round_beats + 64'(correction_beats) + frame_beats +
      64'(extra_bits) + older_beats + 64'(`CHV_WIN_FIXED);

  // quiet in reset and the cycle after
  quiet_after_reset :
  assert property (@(posedge clk) reset_edge |-> !m_axil_awvalid && !m_axil_wvalid &&
      !m_axil_bready && !s_axis_res_tready && !s_axis_round_tready && !m_axis_synd_tvalid &&
      !m_axis_commit_tvalid);

  // AXI4-Lite master rules on m_axil
  aw_held :
  assert property (settled && m_axil_awvalid && !m_axil_awready |=> m_axil_awvalid && $stable(
      m_axil_awaddr
  ));

  w_held :
  assert property (settled && m_axil_wvalid && !m_axil_wready |=> m_axil_wvalid && $stable(
      m_axil_wdata
  ));

  address_and_data_together :
  assert property (settled |-> $rose(m_axil_awvalid) == $rose(m_axil_wvalid));

  one_write_at_a_time :
  assert property ($rose(m_axil_awvalid) |-> !aw_done && !w_done);

  no_response_unasked :
  assert property (m_axil_bready |-> aw_done && w_done);

  // one job at a time, tags from the window counter across streams
  one_window_at_a_time :
  assert property (aw_take && submit_addr |-> !window_open);

  submit_tag :
  assert property (aw_take && submit_addr |-> m_axil_wdata == 32'(submits));

  abort_tag :
  assert property (aw_take && abort_addr |-> m_axil_wdata == 32'(window_tag));

  synd_in_window_order :
  assert property (synd_new |-> owed_count != 0 && m_axis_synd_tuser[7:0] == owed_tags[owed_read]);

  synd_owed_bounded :
  assert property (owed_count <= 4'd4);

  commit_tag :
  assert property (m_axis_commit_tvalid && !commit_inside |->
      m_axis_commit_tdata[7:0] == (cmt_header_only ? 8'd0 : window_tag));

  // the timeout writes ABORT exactly 256 T cycles after the submit's response, plus its latency
  abort_not_early :
  assert property ($rose(
      m_axil_awvalid
  ) && abort_addr &&
      running |-> since_submit == 64'({cfg_timeout, 8'h00}) + 64'd2 && !header_taken);

  abort_not_late :
  assert property (job_submitted && running && !header_taken &&
      since_submit == 64'({cfg_timeout, 8'h00}) |-> ##2 (m_axil_awvalid && abort_addr));

  // no submit after a stop request, up to the next start
  logic stopped;

  always_ff @(posedge clk) begin
    if (!rst_n || stream_start) begin
      stopped <= 1'b0;
    end else if (stop_req && seq_state == `CHV_WIN_STATE_STOP) begin
      stopped <= 1'b1;
    end
  end

  no_submit_after_stop :
  assert property (stopped && m_axil_awvalid && !aw_done && !$past(
      m_axil_awvalid
  ) |-> !submit_addr);

  // the reference load reads slot 0 before a round can be written there again, and
  // ends within ceil(m / 64) + 8 cycles of the reference round's TLAST
  logic        loading;
  logic [31:0] load_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
      load_cycles <= 32'd0;
    end else begin
      load_cycles <= (rounds_done == 32'd0) ? 32'd0 : load_cycles + 32'd1;
      if (build_start && build_ref_only) begin
        loading <= 1'b1;
      end else if (build_done) begin
        loading <= 1'b0;
      end
    end
  end

  load_before_slot_reuse :
  assert property (loading |-> !(ring_wr_en && ring_wr_addr < `CHV_WIN_ROUND_WORDS));

  load_in_time :
  assert property (ref_load |-> load_cycles <= 32'((cfg_m + 63) / 64) + 32'd8);

  // rounds count the cycle after their TLAST
  round_arrival :
  assert property (settled && rounds_done != $past(
      rounds_done
  ) && !$past(
      stream_start
  ) |-> $past(
      s_axis_round_tvalid && s_axis_round_tready && s_axis_round_tlast
  ));

  // cycle bound of every window, checked at its commit packet's last beat
  cycle_bound :
  assert property (span_owed && commit_end |-> manager_cycles <= bound);

  covers_bound_checked :
  cover property (span_owed && commit_end);

  covers_held_packet :
  cover property (span_owed && commit_end && older_beats != 0);

  covers_timeout_abort :
  cover property ($rose(m_axil_awvalid) && abort_addr && running);

endmodule

`default_nettype wire
