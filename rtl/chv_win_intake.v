`include "chv_win_defs.vh"

module chv_win_intake (
    input wire clk,
    input wire rst_n,

    input  wire [63:0] s_axis_round_tdata,
    input  wire        s_axis_round_tuser,
    input  wire        s_axis_round_tlast,
    input  wire        s_axis_round_tvalid,
    output wire        s_axis_round_tready,

    input wire [    `CHV_WIN_M_W-1:0] cfg_m,
    input wire                        checking,
    input wire                        stream_start,
    input wire [`CHV_WIN_STATE_W-1:0] seq_state,
    input wire [`CHV_WIN_ROUND_W-1:0] t0,

    output wire [`CHV_WIN_ROUND_W-1:0] rounds_in,
    output wire [`CHV_WIN_ROUND_W-1:0] rounds_done,
    output wire                        last_received,
    output wire [  `CHV_WIN_SLOTS-1:0] slot_bad,
    output wire                        round_written,
    output wire                        round_bad,
    output wire                        round_dropped,

    output wire                            ring_wr_en,
    output wire [`CHV_WIN_RING_ADDR_W-1:0] ring_wr_addr,
    output wire [                    63:0] ring_wr_data
);

  localparam M_W = `CHV_WIN_M_W;
  localparam ROUND_W = `CHV_WIN_ROUND_W;
  localparam SLOTS = `CHV_WIN_SLOTS;
  localparam SLOT_W = `CHV_WIN_SLOT_W;
  localparam COUNT_W = `CHV_WIN_SLOT_COUNT_W;
  localparam WORD_W = `CHV_WIN_WORD_W;
  localparam RING_ADDR_W = `CHV_WIN_RING_ADDR_W;

  reg ready_ok_reg;
  reg in_packet_reg;
  reg drain_reg;
  reg long_reg;
  reg [WORD_W-1:0] beat_reg;
  reg [SLOT_W-1:0] slot_reg;

  reg [ROUND_W-1:0] rounds_in_reg;
  reg [ROUND_W-1:0] rounds_done_reg;
  reg last_received_reg;
  reg [SLOTS-1:0] slot_bad_reg;
  reg round_written_reg;
  reg round_bad_reg;
  reg round_dropped_reg;

  reg ring_wr_en_reg;
  reg [RING_ADDR_W-1:0] ring_wr_addr_reg;
  reg [63:0] ring_wr_data_reg;

  // round geometry
  wire [M_W-1:0] m_less = cfg_m - 1'b1;
  wire [WORD_W-1:0] word_last = m_less[WORD_W+5:6];
  wire unused_m_bits = ^{m_less[M_W-1:WORD_W+6], m_less[5:0]};

  // slots in use, exact in 7 bits because it never exceeds 64
  wire [COUNT_W-1:0] slots_used = rounds_in_reg[COUNT_W-1:0] - t0[COUNT_W-1:0];
  wire ring_full = (slots_used == SLOTS[COUNT_W-1:0]);
  wire unused_t0_bits = ^t0[ROUND_W-1:COUNT_W];

  // a first beat is written only while the stream runs and waits for rounds. The state shows the
  // stop already in the cycle of the stop request.
  wire take_rounds = (seq_state == `CHV_WIN_STATE_RUN) && !last_received_reg;

  // checking lasts through the stream_start cycle, so the port holds until the state is running
  wire ready_base = ready_ok_reg && !checking;
  wire ready_first = !take_rounds || !ring_full;

  assign s_axis_round_tready = ready_base && (in_packet_reg || ready_first);

  // beat decode
  wire accept = s_axis_round_tvalid && s_axis_round_tready;
  wire first = accept && !in_packet_reg;
  wire writing = in_packet_reg ? !drain_reg : take_rounds;
  wire [WORD_W-1:0] beat = in_packet_reg ? beat_reg : {WORD_W{1'b0}};
  wire at_word_last = (beat == word_last);
  wire [SLOT_W-1:0] slot = in_packet_reg ? slot_reg : rounds_in_reg[SLOT_W-1:0];

  wire round_beat = accept && writing;
  wire round_end = round_beat && s_axis_round_tlast;
  wire end_bad = long_reg || !at_word_last;
  wire drop_end = accept && !writing && s_axis_round_tlast;

  // packet state
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_ok_reg  <= 1'b0;
      in_packet_reg <= 1'b0;
      drain_reg     <= 1'b0;
      long_reg      <= 1'b0;
      beat_reg      <= {WORD_W{1'b0}};
      slot_reg      <= {SLOT_W{1'b0}};
    end else begin
      ready_ok_reg <= 1'b1;

      if (accept) begin
        in_packet_reg <= !s_axis_round_tlast;
      end

      // a packet of the old stream that is still arriving is drained
      if (first) begin
        drain_reg <= !take_rounds;
      end else if (stream_start && in_packet_reg) begin
        drain_reg <= 1'b1;
      end

      if (first) begin
        slot_reg <= slot;
      end

      if (accept && s_axis_round_tlast) begin
        long_reg <= 1'b0;
        beat_reg <= {WORD_W{1'b0}};
      end else if (round_beat) begin
        if (at_word_last) begin
          long_reg <= 1'b1;
        end else if (!long_reg) begin
          beat_reg <= beat + 1'b1;
        end
      end
    end
  end

  // round counters and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      rounds_in_reg     <= {ROUND_W{1'b0}};
      rounds_done_reg   <= {ROUND_W{1'b0}};
      last_received_reg <= 1'b0;
      slot_bad_reg      <= {SLOTS{1'b0}};
      round_written_reg <= 1'b0;
      round_bad_reg     <= 1'b0;
      round_dropped_reg <= 1'b0;
    end else begin
      round_written_reg <= round_end;
      round_bad_reg     <= round_end && end_bad;
      round_dropped_reg <= drop_end;

      if (stream_start) begin
        rounds_in_reg     <= {ROUND_W{1'b0}};
        rounds_done_reg   <= {ROUND_W{1'b0}};
        last_received_reg <= 1'b0;
        slot_bad_reg      <= {SLOTS{1'b0}};
      end else begin
        if (first && take_rounds) begin
          rounds_in_reg <= rounds_in_reg + 1'b1;
        end
        if (round_end) begin
          rounds_done_reg    <= rounds_done_reg + 1'b1;
          last_received_reg  <= s_axis_round_tuser;
          slot_bad_reg[slot] <= end_bad;
        end
      end
    end
  end

  // ring writes, beats past the round's last word are not written
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_wr_en_reg <= 1'b0;
    end else begin
      ring_wr_en_reg <= round_beat && !long_reg;
    end
  end

  always @(posedge clk) begin
    if (round_beat && !long_reg) begin
      ring_wr_addr_reg <= {slot, beat};
      ring_wr_data_reg <= s_axis_round_tdata;
    end
  end

  assign rounds_in = rounds_in_reg;
  assign rounds_done = rounds_done_reg;
  assign last_received = last_received_reg;
  assign slot_bad = slot_bad_reg;
  assign round_written = round_written_reg;
  assign round_bad = round_bad_reg;
  assign round_dropped = round_dropped_reg;

  assign ring_wr_en = ring_wr_en_reg;
  assign ring_wr_addr = ring_wr_addr_reg;
  assign ring_wr_data = ring_wr_data_reg;

endmodule
