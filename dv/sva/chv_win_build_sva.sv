`default_nettype none
`include "chv_win_defs.vh"

module chv_win_build_sva (
    input wire clk,
    input wire rst_n,

    input wire [`CHV_WIN_M_W-1:0] cfg_m,
    input wire [`CHV_WIN_W_W-1:0] cfg_w,
    input wire                    stream_start,

    input wire                       build_start,
    input wire [`CHV_WIN_SLOT_W-1:0] build_slot,
    input wire [   `CHV_WIN_W_W-1:0] build_real,
    input wire [   `CHV_WIN_W_W-1:0] build_capture,
    input wire                       build_ref_only,
    input wire [ `CHV_WIN_TAG_W-1:0] build_tag,
    input wire [`CHV_WIN_BITS_W-1:0] build_bits,
    input wire                       build_ready,
    input wire                       build_done,
    input wire                       build_busy,
    input wire                       job_dead,
    input wire [ `CHV_WIN_SLOTS-1:0] slot_bad,

    input wire [`CHV_WIN_M_ROUND_MAX-1:0] boundary,
    input wire                            boundary_toggle,
    input wire [      `CHV_WIN_CHK_W-1:0] boundary_index,

    input wire                            ring_rd_en,
    input wire [`CHV_WIN_RING_ADDR_W-1:0] ring_rd_addr,

    input wire [                    63:0] m_axis_synd_tdata,
    input wire [`CHV_WIN_SYND_USER_W-1:0] m_axis_synd_tuser,
    input wire                            m_axis_synd_tlast,
    input wire                            m_axis_synd_tvalid,
    input wire                            m_axis_synd_tready,

    input wire capture_en,
    input wire capture_write,
    input wire data_move
);

  localparam M_MAX = `CHV_WIN_M_ROUND_MAX;
  localparam SLOT_W = `CHV_WIN_SLOT_W;
  localparam WORD_W = `CHV_WIN_WORD_W;
  localparam TAG_W = `CHV_WIN_TAG_W;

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

  wire take = m_axis_synd_tvalid && m_axis_synd_tready;

  // packet side: from a packet's start to its last beat
  logic packet;
  logic dead;
  logic [TAG_W-1:0] tag;
  logic [31:0] bits;
  logic [31:0] beats;
  logic [31:0] beats_sent;

  // read side: from any start to its done, a reference load included
  logic load;
  logic [SLOT_W-1:0] slot0;
  logic [31:0] real_rounds;
  logic [31:0] rounds;
  logic [31:0] capture;
  logic [31:0] words;
  logic [31:0] good_reads;
  logic [31:0] reads;
  logic [31:0] moves;
  logic [31:0] captures;
  logic [31:0] last_read;
  logic started;

  wire dead_now = packet && (dead || job_dead);
  wire [SLOT_W-1:0] read_slot = ring_rd_addr[WORD_W+:SLOT_W];
  wire [WORD_W-1:0] read_word = ring_rd_addr[WORD_W-1:0];
  wire [SLOT_W-1:0] read_round6 = read_slot - slot0;
  wire [31:0] read_order = 32'(read_round6) * words + 32'(read_word);

  // good rounds of the window at the start
  function automatic [31:0] good_rounds(input logic [`CHV_WIN_SLOTS-1:0] bad,
                                        input logic [SLOT_W-1:0] first, input int count);
    good_rounds = 32'd0;
    for (int r = 0; r < count; r++) begin
      if (!bad[SLOT_W'(first+SLOT_W'(r))]) begin
        good_rounds = good_rounds + 32'd1;
      end
    end
  endfunction

  wire [31:0] start_words = (32'(cfg_m) + 32'd63) / 32'd64;
  wire [31:0] start_real = build_ref_only ? 32'd1 : 32'(build_real);
  wire packet_start = build_start && !build_ref_only;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet <= 1'b0;
      dead <= 1'b0;
      beats_sent <= 32'd0;
    end else if (packet_start) begin
      packet <= 1'b1;
      dead <= job_dead;
      tag <= build_tag;
      bits <= 32'(build_bits);
      beats <= (32'(build_bits) + 32'd63) / 32'd64;
      beats_sent <= 32'd0;
    end else begin
      if (dead_now) begin
        dead <= 1'b1;
      end
      if (take) begin
        beats_sent <= beats_sent + 32'd1;
      end
      if (take && m_axis_synd_tlast) begin
        packet <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load <= 1'b0;
      reads <= 32'd0;
      moves <= 32'd0;
      captures <= 32'd0;
      started <= 1'b0;
    end else if (build_start) begin
      load <= build_ref_only;
      slot0 <= build_slot;
      real_rounds <= start_real;
      rounds <= build_ref_only ? 32'd1 : 32'(cfg_w);
      capture <= build_ref_only ? 32'd0 : 32'(build_capture);
      words <= start_words;
      good_reads <= good_rounds(slot_bad, build_slot, int'(start_real)) * start_words;
      reads <= 32'd0;
      moves <= 32'd0;
      captures <= 32'd0;
      started <= 1'b0;
    end else begin
      if (ring_rd_en) begin
        reads <= reads + 32'd1;
        last_read <= read_order;
        started <= 1'b1;
      end
      if (data_move) begin
        moves <= moves + 32'd1;
      end
      if (capture_en) begin
        captures <= captures + 32'd1;
      end
      if (build_done && load) begin
        load <= 1'b0;
      end
    end
  end

  // a packet whose job is alive belongs to the running stream, so its bit count is W m of the settings
  bits_of_live_packet :
  assert property (packet_start && !job_dead |-> 32'(build_bits) == 32'(cfg_w) * 32'(cfg_m));

  // start and done. A reference load may start while a dead packet is still presented.
  start_when_ready :
  assert property (build_start |-> build_ready || build_ref_only && !load && dead_now);

  busy_after_start :
  assert property (build_start |=> !build_ready);

  busy_is_packet :
  assert property (settled |-> build_busy == packet);

  ready_when_idle :
  assert property (settled && !packet && !load |-> build_ready);

  not_ready_in_packet :
  assert property (packet |-> !build_ready);

  done_ends_packet :
  assert property (build_done && !load |-> $past(take && m_axis_synd_tlast));

  done_of_reference_load :
  assert property (build_done && load |-> moves == words && captures == words);

  load_done_once :
  assert property (build_done && load |=> build_ready || packet);

  // m_axis_synd rules
  valid_held :
  assert property (m_axis_synd_tvalid && !m_axis_synd_tready |=> m_axis_synd_tvalid && $stable(
      m_axis_synd_tdata
  ) && $stable(
      m_axis_synd_tuser
  ) && $stable(
      m_axis_synd_tlast
  ));

  valid_only_for_packet :
  assert property (m_axis_synd_tvalid |-> packet);

  user_of_packet :
  assert property (m_axis_synd_tvalid |-> m_axis_synd_tuser == {bits[15:0], tag});

  last_on_last_beat :
  assert property (m_axis_synd_tvalid |-> m_axis_synd_tlast == (beats_sent == beats - 32'd1));

  no_beat_past_last :
  assert property (m_axis_synd_tvalid |-> beats_sent < beats);

  // bits at or above W m are zero
  pad_bits_zero :
  assert property (m_axis_synd_tvalid && m_axis_synd_tlast && bits[5:0] != 6'd0 |->
      (m_axis_synd_tdata >> bits[5:0]) == 64'd0);

  // a beat presented after the job died is zero
  wire new_beat = m_axis_synd_tvalid && (!$past(m_axis_synd_tvalid) || $past(take));

  dead_beats_zero :
  assert property (settled && new_beat && $past(dead_now) |-> m_axis_synd_tdata == 64'd0);

  // ring reads, none from the cycle after the job died
  no_read_when_idle :
  assert property (ring_rd_en |-> !build_ready);

  no_read_after_dead :
  assert property (ring_rd_en && !load |-> !dead);

  read_of_real_round :
  assert property (ring_rd_en |-> 32'(read_round6) < real_rounds && 32'(read_word) < words);

  no_read_of_bad_slot :
  assert property (ring_rd_en |-> !slot_bad[read_slot]);

  reads_in_order :
  assert property (ring_rd_en && started |-> read_order > last_read);

  all_reads_of_live_packet :
  assert property (build_done && (load || !dead) |-> reads == good_reads);

  // boundary capture only from window round build_capture
  wire [31:0] move_round = moves / words;

  capture_of_capture_round :
  assert property (capture_en |-> data_move && move_round == capture && (load || !dead));

  capture_of_whole_round :
  assert property (build_done && (load || !dead) |-> captures == words);

  moves_of_live_packet :
  assert property (build_done && (load || !dead) |-> moves == rounds * words);

  capture_written_next :
  assert property (settled |-> capture_write == $past(capture_en));

  boundary_held :
  assert property (settled && !capture_write && !boundary_toggle && !stream_start |=> $stable(
      boundary
  ));

  toggle_flips_one_bit :
  assert property (settled && boundary_toggle && !capture_write && !stream_start |=> (boundary ^ $past(
      boundary
  )) == (M_MAX'(1) << $past(
      boundary_index
  )));

  // cases the tests should reach
  covers_held_beat :
  cover property (m_axis_synd_tvalid && !m_axis_synd_tready && !dead);

  covers_dead_packet :
  cover property (packet && dead && take && m_axis_synd_tlast);

  covers_load_beside_dead_packet :
  cover property (build_start && build_ref_only && packet);

  covers_bad_slot_skipped :
  cover property (build_done && !load && !dead && reads < real_rounds * words);

endmodule

`default_nettype wire
