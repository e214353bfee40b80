`include "chv_win_defs.vh"

module chv_win_build (
    input wire clk,
    input wire rst_n,

    input wire [`CHV_WIN_M_W-1:0] cfg_m,
    input wire [`CHV_WIN_W_W-1:0] cfg_w,
    input wire                    stream_start,

    input  wire                       build_start,
    input  wire [`CHV_WIN_SLOT_W-1:0] build_slot,
    input  wire [   `CHV_WIN_W_W-1:0] build_real,
    input  wire [   `CHV_WIN_W_W-1:0] build_capture,
    input  wire                       build_ref_only,
    input  wire [ `CHV_WIN_TAG_W-1:0] build_tag,
    input  wire [`CHV_WIN_BITS_W-1:0] build_bits,
    output wire                       build_ready,
    output wire                       build_done,
    output wire                       build_busy,
    input  wire                       job_dead,
    input  wire [ `CHV_WIN_SLOTS-1:0] slot_bad,

    /* verilator lint_off SYMRSVDWORD */
    input  wire [`CHV_WIN_M_ROUND_MAX-1:0] reference,
    /* verilator lint_on SYMRSVDWORD */
    output wire [`CHV_WIN_M_ROUND_MAX-1:0] boundary,
    input  wire                            boundary_toggle,
    input  wire [      `CHV_WIN_CHK_W-1:0] boundary_index,

    output wire                            ring_rd_en,
    output wire [`CHV_WIN_RING_ADDR_W-1:0] ring_rd_addr,
    input  wire [                    63:0] ring_rd_data,

    output wire [                    63:0] m_axis_synd_tdata,
    output wire [`CHV_WIN_SYND_USER_W-1:0] m_axis_synd_tuser,
    output wire                            m_axis_synd_tlast,
    output wire                            m_axis_synd_tvalid,
    input  wire                            m_axis_synd_tready
);

  localparam M_MAX = `CHV_WIN_M_ROUND_MAX;
  localparam M_W = `CHV_WIN_M_W;
  localparam W_W = `CHV_WIN_W_W;
  localparam SLOT_W = `CHV_WIN_SLOT_W;
  localparam WORD_W = `CHV_WIN_WORD_W;
  localparam TAG_W = `CHV_WIN_TAG_W;
  localparam BITS_W = `CHV_WIN_BITS_W;
  localparam BEAT_W = `CHV_WIN_BEAT_W;
  localparam PACK_W = 192;
  localparam FILL_W = 8;

  // packet side
  reg packet_reg;
  reg dead_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [BITS_W-1:0] bits_reg;
  reg [BEAT_W-1:0] beat_last_reg;

  // read side
  reg reading_reg;
  reg ref_only_reg;
  reg [SLOT_W-1:0] slot_reg;
  reg [W_W-1:0] real_reg;
  reg [W_W-1:0] capture_reg;
  reg [W_W-1:0] round_last_reg;
  reg [WORD_W-1:0] word_last_reg;
  reg [63:0] tail_mask_reg;
  reg [6:0] tail_bits_reg;

  // read issue
  reg issue_reg;
  reg [W_W-1:0] round_reg;
  reg [WORD_W-1:0] word_reg;

  // ring data stage and its skid
  reg data_valid_reg;
  reg data_ram_reg;
  reg data_capture_reg;
  reg data_tail_reg;
  reg data_last_reg;
  reg [WORD_W-1:0] data_word_reg;
  reg skid_valid_reg;
  reg [63:0] skid_reg;

  // events stage
  reg events_valid_reg;
  reg events_last_reg;
  reg [6:0] events_bits_reg;
  reg [63:0] events_reg;

  // packer and output beat
  reg [PACK_W-1:0] pack_reg;
  reg [FILL_W-1:0] fill_reg;
  reg last_in_reg;
  reg out_valid_reg;
  reg out_last_reg;
  reg [63:0] out_data_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg loaded_all_reg;
  reg done_reg;

  // previous and boundary writes
  reg write_valid_reg;
  reg write_capture_reg;
  reg [WORD_W-1:0] write_word_reg;
  reg [63:0] write_raw_reg;

  reg [M_MAX-1:0] prev_reg;
  reg [M_MAX-1:0] boundary_reg;

  // packet geometry at the start
  wire [M_W-1:0] m_less = cfg_m - 1'b1;
  wire [WORD_W-1:0] start_word_last = m_less[WORD_W+5:6];
  wire [BITS_W-1:0] start_bits_less = build_bits - 1'b1;
  wire [BEAT_W-1:0] start_beat_last = start_bits_less[BEAT_W+5:6];
  wire tail_full = (cfg_m[5:0] == 6'd0);
  wire unused_geometry = ^{
      m_less[M_W-1:WORD_W+6], m_less[5:0], start_bits_less[BITS_W-1:BEAT_W+6], start_bits_less[5:0]
  };

  // A dead packet's next beat is zero from the cycle job_dead rises, but the read pipeline stops a
  // cycle later on dead_reg, because job_dead comes late in the cycle from the result port. A
  // reference load can run while a dead packet of the last stream is still presented, and is never
  // stopped by it.
  wire dead_now = packet_reg && (dead_reg || job_dead);
  wire kill = packet_reg && dead_reg && !ref_only_reg;

  // packer and output
  wire out_free = !out_valid_reg || m_axis_synd_tready;
  wire out_take = out_valid_reg && m_axis_synd_tready;
  wire fill_full = (fill_reg >= 8'd64);
  wire beat_ready = fill_full || (last_in_reg && fill_reg != 8'd0);
  wire emit_live = packet_reg && !dead_reg && out_free && !loaded_all_reg && beat_ready;
  wire emit_dead = dead_now && out_free && !loaded_all_reg;
  wire emit = emit_live || emit_dead;

  // The packer takes a word whenever 64 bits are free without the beat that may leave in the same
  // cycle, so the ring reads do not wait for tready.
  wire pack_accept = events_valid_reg && (fill_reg <= 8'd128);
  wire [PACK_W-1:0] pack_in = {128'd0, events_reg} << fill_reg;
  wire [PACK_W-1:0] pack_merged = pack_accept ? pack_reg | pack_in : pack_reg;
  wire [FILL_W-1:0] fill_merged = pack_accept ? fill_reg + {1'b0, events_bits_reg} : fill_reg;
  wire [FILL_W-1:0] fill_out = fill_full ? 8'd64 : fill_reg;

  // the pipeline moves as a whole when the events stage can drain
  wire advance = !events_valid_reg || pack_accept;

  // read issue
  wire [SLOT_W-1:0] issue_slot = slot_reg + {{(SLOT_W - W_W) {1'b0}}, round_reg};
  wire issue_word_last = (word_reg == word_last_reg);
  wire issue_last = issue_word_last && (round_reg == round_last_reg);
  wire issue_real = (round_reg < real_reg) && !slot_bad[issue_slot];
  wire issue = issue_reg && advance && !kill;
  wire read = issue && issue_real;

  // events of the word in the data stage
  wire [63:0] ram_word = skid_valid_reg ? skid_reg : ring_rd_data;
  wire prev_bypass = write_valid_reg && (write_word_reg == data_word_reg);
  wire [63:0] prev_word = prev_bypass ? write_raw_reg : prev_reg[{data_word_reg, 6'd0}+:64];
  wire [63:0] raw_word = data_ram_reg ? ram_word : prev_word;
  wire [63:0] events_word = (raw_word ^ prev_word) & (data_tail_reg ? tail_mask_reg : {64{1'b1}});
  wire data_move = data_valid_reg && advance && !kill;
  wire capture_en = data_move && data_capture_reg;

  // packet side
  wire packet_start = build_start && !build_ref_only;
  wire packet_end = out_take && out_last_reg;
  wire load_end = ref_only_reg && data_move && data_last_reg;
  wire load_active = (reading_reg && ref_only_reg) || (build_start && build_ref_only);

  always @(posedge clk) begin
    if (!rst_n) begin
      packet_reg    <= 1'b0;
      dead_reg      <= 1'b0;
      tag_reg       <= {TAG_W{1'b0}};
      bits_reg      <= {BITS_W{1'b0}};
      beat_last_reg <= {BEAT_W{1'b0}};
    end else if (packet_start) begin
      packet_reg    <= 1'b1;
      dead_reg      <= job_dead;
      tag_reg       <= build_tag;
      bits_reg      <= build_bits;
      beat_last_reg <= start_beat_last;
    end else begin
      if (dead_now) begin
        dead_reg <= 1'b1;
      end
      if (packet_end) begin
        packet_reg <= 1'b0;
      end
    end
  end

  // the end of a dead packet during a reference load is not reported, so that done means the load
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
    end else begin
      done_reg <= load_end || (packet_end && !load_active);
    end
  end

  // read side
  always @(posedge clk) begin
    if (!rst_n) begin
      reading_reg    <= 1'b0;
      ref_only_reg   <= 1'b0;
      slot_reg       <= {SLOT_W{1'b0}};
      real_reg       <= {W_W{1'b0}};
      capture_reg    <= {W_W{1'b0}};
      round_last_reg <= {W_W{1'b0}};
      word_last_reg  <= {WORD_W{1'b0}};
      tail_mask_reg  <= {64{1'b0}};
      tail_bits_reg  <= 7'd0;
    end else if (build_start) begin
      reading_reg    <= 1'b1;
      ref_only_reg   <= build_ref_only;
      slot_reg       <= build_slot;
      real_reg       <= build_ref_only ? {{(W_W - 1) {1'b0}}, 1'b1} : build_real;
      capture_reg    <= build_ref_only ? {W_W{1'b0}} : build_capture;
      round_last_reg <= build_ref_only ? {W_W{1'b0}} : cfg_w - 1'b1;
      word_last_reg  <= start_word_last;
      tail_mask_reg  <= tail_full ? {64{1'b1}} : ~({64{1'b1}} << cfg_m[5:0]);
      tail_bits_reg  <= tail_full ? 7'd64 : {1'b0, cfg_m[5:0]};
    end else if (kill || (data_move && data_last_reg)) begin
      reading_reg <= 1'b0;
    end
  end

  // read issue, one word a cycle, each round from its first word
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_reg <= 1'b0;
      round_reg <= {W_W{1'b0}};
      word_reg  <= {WORD_W{1'b0}};
    end else if (build_start) begin
      issue_reg <= 1'b1;
      round_reg <= {W_W{1'b0}};
      word_reg  <= {WORD_W{1'b0}};
    end else if (kill) begin
      issue_reg <= 1'b0;
    end else if (issue) begin
      if (issue_word_last) begin
        word_reg  <= {WORD_W{1'b0}};
        round_reg <= round_reg + 1'b1;
        issue_reg <= !issue_last;
      end else begin
        word_reg <= word_reg + 1'b1;
      end
    end
  end

  // ring data stage
  always @(posedge clk) begin
    if (!rst_n) begin
      data_valid_reg   <= 1'b0;
      data_ram_reg     <= 1'b0;
      data_capture_reg <= 1'b0;
      data_tail_reg    <= 1'b0;
      data_last_reg    <= 1'b0;
      data_word_reg    <= {WORD_W{1'b0}};
      skid_valid_reg   <= 1'b0;
    end else if (kill || build_start) begin
      data_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
    end else if (advance) begin
      data_valid_reg   <= issue;
      data_ram_reg     <= read;
      data_capture_reg <= (round_reg == capture_reg);
      data_tail_reg    <= issue_word_last;
      data_last_reg    <= issue_last;
      data_word_reg    <= word_reg;
      skid_valid_reg   <= 1'b0;
    end else if (data_valid_reg && data_ram_reg && !skid_valid_reg) begin
      skid_valid_reg <= 1'b1;
    end
  end

  // the read data of a held word is kept here because the ring returns it for one cycle only
  always @(posedge clk) begin
    if (!advance && !skid_valid_reg) begin
      skid_reg <= ring_rd_data;
    end
  end

  // events stage
  always @(posedge clk) begin
    if (!rst_n) begin
      events_valid_reg <= 1'b0;
      events_last_reg  <= 1'b0;
      events_bits_reg  <= 7'd0;
    end else if (kill || build_start) begin
      events_valid_reg <= 1'b0;
    end else if (advance) begin
      events_valid_reg <= data_valid_reg && !ref_only_reg;
      events_last_reg  <= data_last_reg;
      events_bits_reg  <= data_tail_reg ? tail_bits_reg : 7'd64;
    end
  end

  always @(posedge clk) begin
    if (data_move) begin
      events_reg <= events_word;
    end
  end

  // The previous and boundary words are written one cycle after the data stage, so their enables
  // come from registers and not from the stall. The data stage takes a word written in that cycle
  // from the write register. The boundary is therefore whole one cycle after build_done.
  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_reg   <= 1'b0;
      write_capture_reg <= 1'b0;
    end else begin
      write_valid_reg   <= data_move;
      write_capture_reg <= capture_en;
    end
  end

  always @(posedge clk) begin
    if (data_move) begin
      write_word_reg <= data_word_reg;
      write_raw_reg  <= raw_word;
    end
  end

  wire capture_write = write_valid_reg && write_capture_reg;

  // previous round and boundary
  reg [M_MAX-1:0] prev_next;
  reg [M_MAX-1:0] boundary_next;

  always @* begin
    prev_next = prev_reg;
    boundary_next = boundary_reg;
    if (write_valid_reg) begin
      prev_next[{write_word_reg, 6'd0}+:64] = write_raw_reg;
    end
    if (capture_write) begin
      boundary_next[{write_word_reg, 6'd0}+:64] = write_raw_reg;
    end
    if (boundary_toggle) begin
      boundary_next[boundary_index] = !boundary_next[boundary_index];
    end
  end

  // the reference load starts from zero, so a bad reference round leaves a zero reference
  always @(posedge clk) begin
    if (build_start) begin
      prev_reg <= build_ref_only ? {M_MAX{1'b0}} : reference;
    end else begin
      prev_reg <= prev_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || stream_start) begin
      boundary_reg <= {M_MAX{1'b0}};
    end else begin
      boundary_reg <= boundary_next;
    end
  end

  // packer
  always @(posedge clk) begin
    if (!rst_n) begin
      pack_reg    <= {PACK_W{1'b0}};
      fill_reg    <= {FILL_W{1'b0}};
      last_in_reg <= 1'b0;
    end else if (kill || packet_start) begin
      pack_reg    <= {PACK_W{1'b0}};
      fill_reg    <= {FILL_W{1'b0}};
      last_in_reg <= 1'b0;
    end else begin
      pack_reg    <= emit_live ? {64'd0, pack_merged[PACK_W-1:64]} : pack_merged;
      fill_reg    <= emit_live ? fill_merged - fill_out : fill_merged;
      last_in_reg <= last_in_reg || (pack_accept && events_last_reg);
    end
  end

  // output beat
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_last_reg   <= 1'b0;
      out_data_reg   <= 64'd0;
      beat_reg       <= {BEAT_W{1'b0}};
      loaded_all_reg <= 1'b0;
    end else begin
      if (packet_start) begin
        beat_reg       <= {BEAT_W{1'b0}};
        loaded_all_reg <= 1'b0;
      end else if (emit) begin
        beat_reg       <= beat_reg + 1'b1;
        loaded_all_reg <= (beat_reg == beat_last_reg);
      end

      if (emit) begin
        out_valid_reg <= 1'b1;
        out_last_reg  <= (beat_reg == beat_last_reg);
        out_data_reg  <= emit_dead ? 64'd0 : pack_reg[63:0];
      end else if (out_take) begin
        out_valid_reg <= 1'b0;
        out_last_reg  <= 1'b0;
      end
    end
  end

  assign build_ready = !packet_reg && !reading_reg;
  assign build_done = done_reg;
  assign build_busy = packet_reg;
  assign boundary = boundary_reg;

  assign ring_rd_en = read;
  assign ring_rd_addr = {issue_slot, word_reg};

  assign m_axis_synd_tdata = out_data_reg;
  assign m_axis_synd_tuser = {bits_reg, tag_reg};
  assign m_axis_synd_tlast = out_last_reg;
  assign m_axis_synd_tvalid = out_valid_reg;

endmodule
