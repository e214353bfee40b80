`default_nettype none
`include "chv_win_defs.vh"

module chv_win_seq_sva (
    input wire clk,
    input wire rst_n,

    input wire [      `CHV_WIN_W_W-1:0] cfg_w,
    input wire [      `CHV_WIN_W_W-1:0] cfg_c,
    input wire                          cfg_ref_mode,
    input wire [`CHV_WIN_TIMEOUT_W-1:0] cfg_timeout,
    input wire                          stream_start,
    input wire                          stop_req,
    input wire [  `CHV_WIN_STATE_W-1:0] seq_state,
    input wire [  `CHV_WIN_ROUND_W-1:0] t0,
    input wire [    `CHV_WIN_TAG_W-1:0] next_tag,
    input wire                          job_outstanding,

    input wire [`CHV_WIN_ROUND_W-1:0] rounds_done,
    input wire                        last_received,

    input wire                      sub_req,
    input wire                      sub_abort,
    input wire [`CHV_WIN_TAG_W-1:0] sub_tag,
    input wire                      sub_ready,
    input wire                      sub_done,
    input wire                      sub_okay,

    input wire build_start,
    input wire build_ready,
    input wire build_ref_only,
    input wire job_dead,

    input wire                      job_live,
    input wire [`CHV_WIN_TAG_W-1:0] job_tag,
    input wire                      res_header,
    input wire                      res_done,
    input wire                      res_stale,
    input wire [`CHV_WIN_TAG_W-1:0] res_stale_tag,

    input wire                             cmt_req,
    input wire                             cmt_header_only,
    input wire                             cmt_corrected,
    input wire [       `CHV_WIN_TAG_W-1:0] cmt_tag,
    input wire [`CHV_WIN_RES_STATUS_W-1:0] cmt_status,
    input wire [     `CHV_WIN_CAUSE_W-1:0] cmt_cause,
    input wire                             cmt_final,
    input wire                             cmt_stop,
    input wire [     `CHV_WIN_ROUND_W-1:0] cmt_round,
    input wire [         `CHV_WIN_W_W-1:0] cmt_count,
    input wire                             ref_load,
    input wire                             cmt_done,

    input wire                        header_accept,
    input wire [`CHV_WIN_STATE_W-1:0] state_reg,
    input wire [                 3:0] phase,
    input wire [                 2:0] held_count_reg,
    input wire                        packet_pending_reg,
    input wire                        timeout_now
);

  localparam [3:0] PH_WAIT = 4'd0;
  localparam [3:0] PH_SUBMIT = 4'd3;
  localparam [3:0] PH_JOB = 4'd4;
  localparam [3:0] PH_STOP_ABORT = 4'd7;
  localparam [3:0] PH_STOP_WAIT = 4'd8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  wire         running = (state_reg == `CHV_WIN_STATE_RUN);
  wire         submit = sub_req && !sub_abort;
  wire         abort = sub_req && sub_abort;
  wire  [31:0] timeout_cycles = {cfg_timeout, 8'h00};

  // window counter, cleared by reset alone
  logic [ 7:0] windows;
  logic        window_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      windows <= 8'd0;
      window_open <= 1'b0;
    end else begin
      if (submit) begin
        windows <= windows + 8'd1;
        window_open <= 1'b1;
      end
      if (cmt_req) begin
        window_open <= 1'b0;
      end
    end
  end

  // cycles since the last response of the submit unit, the response itself is one cycle earlier
  logic [31:0] since_response;
  logic        header_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_response <= 32'd0;
      header_seen <= 1'b0;
    end else begin
      since_response <= sub_done ? 32'd2 : since_response + 32'd1;
      if (sub_done || res_header) begin
        header_seen <= res_header;
      end
    end
  end

  // stream state
  start_only_when_idle :
  assert property (stream_start |-> seq_state == `CHV_WIN_STATE_IDLE);

  start_runs :
  assert property (stream_start |=> running && t0 == '0);

  // stopping is entered exactly in a running cycle with a stop request, so a request in any
  // other state has no effect
  stop_enters_stopping :
  assert property (settled |-> $rose(
      seq_state == `CHV_WIN_STATE_STOP
  ) == (stop_req && running) and (stop_req && running |=> seq_state == `CHV_WIN_STATE_STOP));

  // one job at a time, tags from the window counter
  submit_when_no_window :
  assert property (submit |-> !window_open && !job_outstanding && sub_ready);

  request_when_ready :
  assert property (sub_req |-> sub_ready);

  tag_is_counter :
  assert property (submit |-> sub_tag == windows);

  next_tag_is_counter :
  assert property (next_tag == windows);

  job_tag_follows_submit :
  assert property (window_open |-> job_tag == windows - 8'd1);

  window_packet_tag :
  assert property (cmt_req && !cmt_header_only |-> cmt_tag == windows - 8'd1 && window_open);

  // t0 moves by exactly C' at each decision, and by one for the reference round
  decision_moves_t0 :
  assert property (cmt_req |=> t0 == $past(t0) + 32'($past(cmt_count)));

  header_carries_t0 :
  assert property (settled && cmt_req |-> cmt_round == $past(t0));

  t0_held :
  assert property (settled && !cmt_req && !stream_start |=> t0 == $past(
      t0
  ) || ($past(
      t0
  ) == 32'd0 && t0 == 32'd1 && cfg_ref_mode));

  reference_round_once :
  assert property (ref_load |-> t0 == 32'd1 && cfg_ref_mode);

  reference_round_freed :
  assert property (cfg_ref_mode && running && rounds_done != '0 |-> t0 != '0);

  // committed rounds, C in a full window and L - t0 in the final one
  committed_count :
  assert property (cmt_req && !cmt_header_only && !cmt_final |-> cmt_count == cfg_c);

  final_count :
  assert property (cmt_req && !cmt_header_only && cmt_final |->
      last_received && 32'(cmt_count) == rounds_done - t0 && cmt_count <= cfg_w && cmt_count != '0);

  header_only_count :
  assert property (cmt_req && cmt_header_only |-> cmt_count == '0 && cmt_final &&
      cmt_status == `CHV_WIN_DEC_NONE && cmt_tag == '0 && !cmt_corrected);

  failure_not_corrected :
  assert property (cmt_req && cmt_cause != `CHV_WIN_CAUSE_NONE |-> !cmt_corrected);

  // the result header and its job
  live_only_for_job :
  assert property (job_live |-> window_open && (phase == PH_JOB || phase == PH_SUBMIT));

  dead_in_stop_cycle :
  assert property (stop_req && running |-> !job_live);

  dead_in_timeout_cycle :
  assert property (timeout_now |-> !job_live);

  header_for_live_job :
  assert property (res_header |-> $past(job_live));

  // timeout exactly 256 T cycles after the submit's response
  timeout_at_limit :
  assert property (timeout_now |-> since_response == timeout_cycles && !header_seen);

  timeout_not_missed :
  assert property (phase == PH_JOB && since_response == timeout_cycles && !header_seen &&
      !res_header && !(stop_req && running) |-> timeout_now);

  timeout_aborts :
  assert property (timeout_now |=> abort);

  // stop ends within its stated time
  stop_without_job_ends_at_once :
  assert property (stop_req && running && phase == PH_WAIT |=> cmt_req && cmt_stop);

  stop_wait_bounded :
  assert property (phase == PH_STOP_WAIT |-> since_response <= timeout_cycles);

  stop_wait_ends :
  assert property (phase == PH_STOP_WAIT && since_response == timeout_cycles |=> cmt_req &&
      cmt_stop);

  stale_ends_stop_wait :
  assert property (phase == PH_STOP_WAIT && res_stale && res_stale_tag == job_tag |=> cmt_req &&
      cmt_stop);

  stop_abort_follows :
  assert property (stop_req && running && phase == PH_JOB && !res_header |=> abort);

  // packets of the build
  packet_when_ready :
  assert property (build_start && !build_ref_only |-> build_ready);

  dead_from_death_cycle :
  assert property (header_accept || timeout_now || stop_req && running && phase == PH_JOB |->
      job_dead);

  dead_stays :
  assert property (job_dead |=> job_dead || build_start);

  // at most four packets wait behind a presented one
  waiting_bounded :
  assert property (held_count_reg <= 3'd3);

  no_window_while_four_wait :
  assert property (submit |-> !(held_count_reg == 3'd3 && packet_pending_reg));

  dead_at_decision :
  assert property (cmt_req |-> job_dead || !window_open);

  covers_timeout :
  cover property (timeout_now);

  covers_stop_during_job :
  cover property (stop_req && running && phase == PH_JOB);

  covers_stop_stale :
  cover property (phase == PH_STOP_WAIT && res_stale);

  covers_submit_error :
  cover property (sub_done && !sub_okay && phase == PH_SUBMIT);

endmodule

`default_nettype wire
