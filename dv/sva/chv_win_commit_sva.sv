`default_nettype none
`include "chv_win_defs.vh"

module chv_win_commit_sva (
    input wire clk,
    input wire rst_n,

    input wire [`CHV_WIN_N_W-1:0] cfg_n,
    input wire                    stream_start,

    input wire                             cmt_req,
    input wire                             cmt_header_only,
    input wire                             cmt_corrected,
    input wire [       `CHV_WIN_TAG_W-1:0] cmt_tag,
    input wire [`CHV_WIN_RES_STATUS_W-1:0] cmt_status,
    input wire [     `CHV_WIN_CAUSE_W-1:0] cmt_cause,
    input wire                             cmt_bad,
    input wire                             cmt_final,
    input wire                             cmt_stop,
    input wire [       `CHV_WIN_ERR_W-1:0] cmt_err,
    input wire [      `CHV_WIN_ITER_W-1:0] cmt_iter,
    input wire [    `CHV_WIN_TRIALS_W-1:0] cmt_trials,
    input wire [     `CHV_WIN_ROUND_W-1:0] cmt_round,
    input wire [         `CHV_WIN_W_W-1:0] cmt_count,
    input wire [    `CHV_WIN_BEST_U_W-1:0] cmt_best_u,
    input wire                             cmt_done,
    input wire                             cmt_failed,
    input wire                             cmt_final_sent,

    input wire                            ref_load,
    input wire [`CHV_WIN_M_ROUND_MAX-1:0] boundary,
    input wire [`CHV_WIN_M_ROUND_MAX-1:0] reference,

    input wire                        update_toggle,
    input wire [`CHV_WIN_QUBIT_W-1:0] update_index,

    input wire [`CHV_WIN_FRAME_WORD_W-1:0] frame_word_index,
    input wire [                     31:0] frame_word,

    input wire [63:0] m_axis_commit_tdata,
    input wire        m_axis_commit_tlast,
    input wire        m_axis_commit_tvalid,
    input wire        m_axis_commit_tready,

    input wire [`CHV_WIN_N_FRAME_MAX-1:0] frame_reg,
    input wire [`CHV_WIN_N_FRAME_MAX-1:0] update_reg
);

  localparam N_MAX = `CHV_WIN_N_FRAME_MAX;

  default clocking cb @(posedge clk);
  endclocking

  // the reset is sampled like the design's flops see it
  default disable iff (!$sampled(
      rst_n
  ));

  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  wire              take = m_axis_commit_tvalid && m_axis_commit_tready;
  wire              packet_end = take && m_axis_commit_tlast;

  // update model from the toggles alone, cleared in the cycle after the last beat
  logic [N_MAX-1:0] update_model;
  logic [N_MAX-1:0] update_next;
  logic             clear_due;

  always_ff @(posedge clk) begin
    clear_due <= rst_n && packet_end;
  end

  always_comb begin
    update_next = clear_due ? '0 : update_model;
    if (update_toggle) begin
      update_next[update_index] = !update_next[update_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || stream_start) begin
      update_model <= '0;
    end else begin
      update_model <= update_next;
    end
  end

  // packet tracking, fields latched at the request
  logic             active;
  logic             header_only;
  logic             corrected;
  logic             failed;
  logic             final_flag;
  logic [     31:0] beats;
  logic [     31:0] sent;
  logic [     31:0] n_bits;
  logic [     63:0] header0;
  logic [     63:0] header1;
  logic [N_MAX-1:0] update_sent;

  wire  [     31:0] update_beats = (32'(cfg_n) + 32'd63) / 32'd64;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      sent   <= 32'd0;
    end else if (cmt_req) begin
      active <= 1'b1;
      header_only <= cmt_header_only;
      corrected <= cmt_corrected;
      failed <= (cmt_cause != `CHV_WIN_CAUSE_NONE);
      final_flag <= cmt_final;
      beats <= cmt_header_only ? 32'd2 : 32'd2 + update_beats;
      sent <= 32'd0;
      n_bits <= 32'(cfg_n);
      update_sent <= update_model;
      header0 <= {
        cmt_trials,
        cmt_iter,
        cmt_err,
        cmt_cause,
        6'd0,
        cmt_stop,
        cmt_final,
        cmt_cause == `CHV_WIN_CAUSE_TIMEOUT,
        cmt_cause != `CHV_WIN_CAUSE_NONE,
        cmt_bad,
        cmt_corrected,
        cmt_status,
        cmt_tag
      };
      header1 <= {8'd0, cmt_best_u, 3'd0, cmt_count, cmt_round};
    end else begin
      if (take) begin
        sent <= sent + 32'd1;
      end
      if (packet_end) begin
        active <= 1'b0;
      end
    end
  end

  // the expected update beat
  logic [63:0] update_word;

  always_comb begin
    for (int i = 0; i < 64; i++) begin
      update_word[i] = corrected && (64 * (sent - 32'd2) + 32'(i) < n_bits) &&
          update_sent[64*(sent-2)+i];
    end
  end

  // requests
  request_between_packets :
  assert property (cmt_req |-> !active && !m_axis_commit_tvalid);

  // m_axis_commit rules
  valid_held :
  assert property (m_axis_commit_tvalid && !m_axis_commit_tready |=> m_axis_commit_tvalid &&
      $stable(
      m_axis_commit_tdata
  ) && $stable(
      m_axis_commit_tlast
  ));

  valid_only_in_packet :
  assert property (m_axis_commit_tvalid |-> active);

  first_beat_follows_request :
  assert property (cmt_req |=> m_axis_commit_tvalid);

  last_on_last_beat :
  assert property (m_axis_commit_tvalid |-> m_axis_commit_tlast == (sent == beats - 32'd1));

  // beats
  header0_fields :
  assert property (m_axis_commit_tvalid && sent == 32'd0 |-> m_axis_commit_tdata == header0);

  header1_fields :
  assert property (m_axis_commit_tvalid && sent == 32'd1 |-> m_axis_commit_tdata == header1);

  update_beat :
  assert property (m_axis_commit_tvalid && sent >= 32'd2 |-> m_axis_commit_tdata == update_word);

  // update register, cleared with the last beat
  update_matches_toggles :
  assert property (settled |-> update_reg == update_model);

  update_cleared_after_packet :
  assert property (packet_end ##1 !update_toggle |=> update_reg == '0);

  no_commit_before_clear :
  assert property (packet_end |=> !(cmt_req && cmt_corrected) && !update_toggle);

  // frame and reference
  frame_takes_update :
  assert property (cmt_req && cmt_corrected |=> frame_reg == $past(frame_reg ^ update_reg));

  frame_held :
  assert property (settled && !(cmt_req && cmt_corrected) && !stream_start |=> $stable(frame_reg));

  reference_takes_boundary :
  assert property (cmt_req && cmt_corrected || ref_load |=> reference == $past(boundary));

  reference_held :
  assert property (settled && !(cmt_req && cmt_corrected) && !ref_load && !stream_start |=> $stable(
      reference
  ));

  start_clears_state :
  assert property (stream_start |=> frame_reg == '0 && update_reg == '0 && reference == '0);

  frame_word_select :
  assert property (!$isunknown(
      frame_word_index
  ) |-> frame_word == frame_reg[32*frame_word_index+:32]);

  // done in the cycle of the last beat
  done_with_last_beat :
  assert property (cmt_done == packet_end);

  done_flags :
  assert property (cmt_done |-> cmt_failed == failed && cmt_final_sent == final_flag);

  flags_with_done :
  assert property (cmt_failed || cmt_final_sent |-> cmt_done);

  // cases the tests should reach
  covers_corrected_window :
  cover property (packet_end && corrected);

  covers_failed_window :
  cover property (packet_end && failed && !header_only);

  covers_header_only :
  cover property (packet_end && header_only);

  covers_held_beat :
  cover property (m_axis_commit_tvalid && !m_axis_commit_tready);

endmodule

`default_nettype wire
