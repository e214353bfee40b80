`default_nettype none
`include "chv_win_defs.vh"

module chv_win_intake_sva (
    input wire clk,
    input wire rst_n,

    input wire [63:0] s_axis_round_tdata,
    input wire        s_axis_round_tuser,
    input wire        s_axis_round_tlast,
    input wire        s_axis_round_tvalid,
    input wire        s_axis_round_tready,

    input wire [    `CHV_WIN_M_W-1:0] cfg_m,
    input wire                        checking,
    input wire                        stream_start,
    input wire [`CHV_WIN_STATE_W-1:0] seq_state,
    input wire [`CHV_WIN_ROUND_W-1:0] t0,

    input wire [`CHV_WIN_ROUND_W-1:0] rounds_in,
    input wire [`CHV_WIN_ROUND_W-1:0] rounds_done,
    input wire                        last_received,
    input wire [  `CHV_WIN_SLOTS-1:0] slot_bad,
    input wire                        round_written,
    input wire                        round_bad,
    input wire                        round_dropped,

    input wire                            ring_wr_en,
    input wire [`CHV_WIN_RING_ADDR_W-1:0] ring_wr_addr,
    input wire [                    63:0] ring_wr_data
);

  localparam SLOTS = `CHV_WIN_SLOTS;
  localparam SLOT_W = `CHV_WIN_SLOT_W;
  localparam WORD_W = `CHV_WIN_WORD_W;

  default clocking cb @(posedge clk);
  endclocking

  // the reset is sampled like the design's flops see it
  default disable iff (!$sampled(
      rst_n
  ));

  // checks that start after cycle 0
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  wire               accept = s_axis_round_tvalid && s_axis_round_tready;
  wire               running = (seq_state == `CHV_WIN_STATE_RUN);
  wire               taking = running && !last_received;
  wire  [      31:0] words = (32'(cfg_m) + 32'd63) / 32'd64;
  wire  [      31:0] in_use = rounds_in - t0;

  // packet tracking from the port
  logic              active;
  logic              written;
  logic [      31:0] beats;
  logic [SLOT_W-1:0] slot;

  wire               first = accept && !active;
  wire               write_now = active ? written : taking;
  wire  [      31:0] beat_now = active ? beats : 32'd0;
  wire  [SLOT_W-1:0] slot_now = active ? slot : rounds_in[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active  <= 1'b0;
      written <= 1'b0;
      beats   <= 32'd0;
      slot    <= '0;
    end else begin
      if (accept) begin
        active <= !s_axis_round_tlast;
        beats  <= beat_now + 32'd1;
      end
      if (first) begin
        written <= write_now;
        slot    <= slot_now;
      end else if (stream_start) begin
        written <= 1'b0;
      end
    end
  end

  // reset and cycle 0
  ready_low_out_of_reset :
  assert property (disable iff (1'b0) $past(!rst_n) |-> !s_axis_round_tready);

  // s_axis_round rules
  source_holds_payload :
  assert property (s_axis_round_tvalid && !s_axis_round_tready |=> s_axis_round_tvalid && $stable(
      s_axis_round_tdata
  ) && $stable(
      s_axis_round_tuser
  ) && $stable(
      s_axis_round_tlast
  ));

  ready_low_while_checking :
  assert property (checking || stream_start |-> !s_axis_round_tready);

  ready_within_packet :
  assert property (settled && active && !checking && !stream_start |-> s_axis_round_tready);

  ready_at_first_beat :
  assert property (settled && !active && !checking && !stream_start |->
      s_axis_round_tready == !(taking && in_use == 32'd64));

  // ring occupancy
  slots_never_above_ring :
  assert property (settled && running |-> in_use <= 32'(SLOTS));

  done_follows_in :
  assert property (settled |-> rounds_in - rounds_done <= 32'd1);

  all_done_after_last :
  assert property (settled && last_received |-> rounds_in == rounds_done);

  in_counts_first_beats :
  assert property (settled && !stream_start |=> rounds_in == $past(
      rounds_in
  ) + 32'($past(
      first && write_now
  )));

  done_counts_written_rounds :
  assert property (settled && !stream_start |=> rounds_done == $past(
      rounds_done
  ) + 32'($past(
      accept && s_axis_round_tlast && write_now
  )));

  start_clears_counters :
  assert property (stream_start |=> rounds_in == 32'd0 && rounds_done == 32'd0 && !last_received &&
      slot_bad == '0);

  no_round_after_last :
  assert property (last_received && !stream_start |=> $stable(rounds_in));

  last_flag_from_tlast_beat :
  assert property (settled && !stream_start && $rose(
      last_received
  ) |-> $past(
      accept && s_axis_round_tlast && s_axis_round_tuser && write_now
  ));

  // round end pulses
  written_after_round_tlast :
  assert property (settled |-> round_written == $past(accept && s_axis_round_tlast && write_now));

  dropped_after_drain_tlast :
  assert property (settled |-> round_dropped == $past(accept && s_axis_round_tlast && !write_now));

  bad_by_beat_count :
  assert property (settled |-> round_bad == $past(
      accept && s_axis_round_tlast && write_now && (beat_now + 32'd1 != words)
  ));

  bad_flag_of_slot :
  assert property (round_written |-> slot_bad[rounds_done[SLOT_W-1:0]-1'b1] == round_bad);

  // ring writes, slot rounds_in mod 64 and only beats within the round
  write_of_round_beat :
  assert property (settled |-> ring_wr_en == $past(accept && write_now && beat_now < words));

  write_address :
  assert property (settled && ring_wr_en |-> ring_wr_addr == {$past(
      slot_now
  ), $past(
      beat_now[WORD_W-1:0]
  )} && ring_wr_data == $past(
      s_axis_round_tdata
  ));

  write_slot_of_newest_round :
  assert property (ring_wr_en |-> ring_wr_addr[WORD_W+:SLOT_W] == rounds_in[SLOT_W-1:0] - 1'b1);

  // the slot's previous round, rounds_in - 65, is committed. The round written may already be free,
  // because the reference round's slot is freed in the cycle its last word is written.
  write_to_free_slot :
  assert property (ring_wr_en |-> in_use <= 32'(SLOTS));

  // cases the tests should reach
  covers_full_ring :
  cover property (settled && !active && s_axis_round_tvalid && !s_axis_round_tready && !checking);

  covers_short_round :
  cover property (round_bad && $past(beat_now + 32'd1 < words));

  covers_long_round :
  cover property (round_bad && $past(beat_now + 32'd1 > words));

  covers_dropped_round :
  cover property (round_dropped);

endmodule

`default_nettype wire
