`include "chv_defs.vh"

module chv_synd_intake #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    s_axis_tvalid,
    s_axis_tready,
    code_m,
    jobq_push,
    jobq_push_slot,
    jobq_push_tag,
    jobq_push_wait,
    jobq_head_slot,
    abort_queued,
    abort_slot,
    synd_timeout,
    stray_pulse,
    job_start,
    head_synd_ready,
    head_synd_err,
    head_synd_buf,
    synd_release,
    synd_buf0,
    synd_buf1
);

  `include "chv_params.vh"

  input wire clk;
  input wire rst_n;

  input wire [63:0] s_axis_tdata;
  input wire [`CHV_AXIS_USER_W-1:0] s_axis_tuser;
  input wire s_axis_tlast;
  input wire s_axis_tvalid;
  output wire s_axis_tready;

  input wire [M_W-1:0] code_m;

  input wire jobq_push;
  input wire [1:0] jobq_push_slot;
  input wire [`CHV_TAG_W-1:0] jobq_push_tag;
  input wire jobq_push_wait;
  input wire [1:0] jobq_head_slot;
  input wire abort_queued;
  input wire [1:0] abort_slot;
  input wire [`CHV_TIMEOUT_W-1:0] synd_timeout;
  output wire stray_pulse;

  input wire job_start;
  output wire head_synd_ready;
  output wire [`CHV_ERR_W-1:0] head_synd_err;
  output wire head_synd_buf;
  input wire synd_release;

  output wire [M_MAX-1:0] synd_buf0;
  output wire [M_MAX-1:0] synd_buf1;

  localparam SLOTS = `CHV_JOBQ_DEPTH;
  localparam SLOT_W = 2;
  localparam BEAT_W = SYND_WORD_W + 1;
  localparam COUNT_W = `CHV_TIMEOUT_W + 8;

  // job mirror states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] SLOT_EMPTY = 3'd0;
  localparam [STATE_W-1:0] SLOT_HELD = 3'd1;
  localparam [STATE_W-1:0] SLOT_WAIT = 3'd2;
  localparam [STATE_W-1:0] SLOT_LOAD = 3'd3;
  localparam [STATE_W-1:0] SLOT_READY = 3'd4;

  reg     [   STATE_W-1:0] slot_state_reg    [0:SLOTS-1];
  reg     [   STATE_W-1:0] slot_state_next   [0:SLOTS-1];
  reg     [`CHV_TAG_W-1:0] slot_tag_reg      [0:SLOTS-1];
  reg     [`CHV_ERR_W-1:0] slot_err_reg      [0:SLOTS-1];
  reg     [`CHV_ERR_W-1:0] slot_err_next     [0:SLOTS-1];
  reg                      slot_buf_reg      [0:SLOTS-1];
  reg                      slot_buf_next     [0:SLOTS-1];

  reg                      packet_reg;
  reg                      packet_paired_reg;
  reg     [    SLOT_W-1:0] packet_slot_reg;
  reg                      packet_buf_reg;
  reg     [    BEAT_W-1:0] beat_reg;
  reg                      stray_reg;

  reg                      run_buf_valid_reg;
  reg                      run_buf_reg;

  reg                      wait_track_reg;
  reg     [    SLOT_W-1:0] wait_slot_reg;
  reg     [   COUNT_W-1:0] wait_count_reg;

  reg     [     M_MAX-1:0] synd_buf0_reg;
  reg     [     M_MAX-1:0] synd_buf1_reg;

  integer                  slot;
  integer                  rank;
  integer                  word;

  // waiting jobs in age order
  reg     [     SLOTS-1:0] waiting;
  reg     [     SLOTS-1:0] tag_match;
  reg     [     SLOTS-1:0] older_than_match;
  reg                      oldest_found;
  reg     [    SLOT_W-1:0] oldest_slot;
  reg                      match_found;
  reg     [    SLOT_W-1:0] match_slot;
  reg     [    SLOT_W-1:0] rank_slot;
  reg     [    SLOT_W-1:0] match_rank;

  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      waiting[slot]   = (slot_state_reg[slot] == SLOT_WAIT);
      tag_match[slot] = waiting[slot] && (slot_tag_reg[slot] == s_axis_tuser[`CHV_TAG_W-1:0]);
    end

    oldest_found = 1'b0;
    oldest_slot  = {SLOT_W{1'b0}};
    match_found  = 1'b0;
    match_slot   = {SLOT_W{1'b0}};
    match_rank   = {SLOT_W{1'b0}};
    for (rank = SLOTS - 1; rank >= 0; rank = rank - 1) begin
      rank_slot = jobq_head_slot + rank[SLOT_W-1:0];
      if (waiting[rank_slot]) begin
        oldest_found = 1'b1;
        oldest_slot  = rank_slot;
      end
      if (tag_match[rank_slot]) begin
        match_found = 1'b1;
        match_slot  = rank_slot;
        match_rank  = rank[SLOT_W-1:0];
      end
    end

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rank_slot = slot[SLOT_W-1:0] - jobq_head_slot;
      older_than_match[slot] = waiting[slot] && (rank_slot < match_rank);
    end
  end

  // buffer ownership
  reg [1:0] buf_busy;

  always @* begin
    buf_busy = 2'b00;
    if (packet_reg && packet_paired_reg) begin
      buf_busy[packet_buf_reg] = 1'b1;
    end
    if (run_buf_valid_reg) begin
      buf_busy[run_buf_reg] = 1'b1;
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (slot_state_reg[slot] == SLOT_LOAD || slot_state_reg[slot] == SLOT_READY) begin
        buf_busy[slot_buf_reg[slot]] = 1'b1;
      end
    end
  end

  // first free buffer
  wire pick_buf = buf_busy[0];

  // beat decode
  wire accept = s_axis_tvalid && s_axis_tready;
  wire first_beat = !packet_reg;
  wire pair_hit = first_beat && match_found;
  wire [SLOT_W-1:0] beat_slot = first_beat ? match_slot : packet_slot_reg;
  wire beat_buf = first_beat ? pick_buf : packet_buf_reg;
  wire [BEAT_W-1:0] beat_index = first_beat ? {BEAT_W{1'b0}} : beat_reg;
  wire beat_live = first_beat ? match_found
                              : (packet_paired_reg && slot_state_reg[packet_slot_reg] == SLOT_LOAD);

  wire [BEAT_W-1:0] expected_beats = code_m[M_W-1:6] + {{(BEAT_W - 1) {1'b0}}, |code_m[5:0]};
  wire at_expected_end = (beat_index == expected_beats - 1'b1);
  wire count_ok = (s_axis_tuser[`CHV_AXIS_USER_W-1:`CHV_TAG_W] == {{(`CHV_AXIS_USER_W - `CHV_TAG_W - M_W) {1'b0}}, code_m});

  wire beat_write = accept && beat_live;
  wire beat_done = beat_write && s_axis_tlast && at_expected_end && count_ok;
  wire beat_fail = beat_write && (s_axis_tlast ? !(at_expected_end && count_ok) : at_expected_end);

  wire buf_free = (buf_busy != 2'b11);

  assign s_axis_tready = packet_reg || (oldest_found && buf_free);

  // syndrome wait limit, compared on the stored count to keep it off the head-slot path.
  // cycles with both buffers in use do not count, because the block itself holds the packet back.
  wire wait_same = oldest_found && wait_track_reg && (oldest_slot == wait_slot_reg);
  wire [COUNT_W-1:0] wait_count_more = (&wait_count_reg) ? wait_count_reg : wait_count_reg + 1'b1;
  wire wait_limit = (synd_timeout != {`CHV_TIMEOUT_W{1'b0}}) &&
      (wait_count_more[COUNT_W-1:8] >= synd_timeout);
  wire [COUNT_W-1:0] wait_held = wait_same ? wait_count_reg : {COUNT_W{1'b0}};
  wire [COUNT_W-1:0] wait_counted = wait_same ? wait_count_more : {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] wait_cycles = buf_free ? wait_counted : wait_held;
  wire timeout_fire = wait_same && buf_free && wait_limit && !(accept && pair_hit);

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_track_reg <= 1'b0;
      wait_slot_reg  <= {SLOT_W{1'b0}};
      wait_count_reg <= {COUNT_W{1'b0}};
    end else begin
      wait_track_reg <= oldest_found;
      wait_slot_reg  <= oldest_slot;
      wait_count_reg <= wait_cycles;
    end
  end

  // job mirror
  always @* begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_state_next[slot] = slot_state_reg[slot];
      slot_err_next[slot]   = slot_err_reg[slot];
      slot_buf_next[slot]   = slot_buf_reg[slot];

      if (accept && pair_hit && older_than_match[slot]) begin
        slot_state_next[slot] = SLOT_HELD;
        slot_err_next[slot]   = `CHV_ERR_SYND_MISSING;
      end

      if (timeout_fire && oldest_slot == slot[SLOT_W-1:0]) begin
        slot_state_next[slot] = SLOT_HELD;
        slot_err_next[slot]   = `CHV_ERR_SYND_TIMEOUT;
      end

      if (beat_write && beat_slot == slot[SLOT_W-1:0]) begin
        slot_buf_next[slot] = beat_buf;
        if (beat_done) begin
          slot_state_next[slot] = SLOT_READY;
        end else if (beat_fail) begin
          slot_state_next[slot] = SLOT_HELD;
          slot_err_next[slot]   = `CHV_ERR_SYND_LENGTH;
        end else begin
          slot_state_next[slot] = SLOT_LOAD;
        end
      end

      if (abort_queued && abort_slot == slot[SLOT_W-1:0] &&
          (slot_state_reg[slot] == SLOT_WAIT || slot_state_reg[slot] == SLOT_LOAD)) begin
        slot_state_next[slot] = SLOT_HELD;
      end

      if (job_start && jobq_head_slot == slot[SLOT_W-1:0]) begin
        slot_state_next[slot] = SLOT_EMPTY;
        slot_err_next[slot]   = `CHV_ERR_NONE;
      end

      if (jobq_push && jobq_push_slot == slot[SLOT_W-1:0]) begin
        slot_state_next[slot] = jobq_push_wait ? SLOT_WAIT : SLOT_HELD;
        slot_err_next[slot]   = `CHV_ERR_NONE;
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (!rst_n) begin
        slot_state_reg[slot] <= SLOT_EMPTY;
        slot_err_reg[slot]   <= `CHV_ERR_NONE;
        slot_buf_reg[slot]   <= 1'b0;
        slot_tag_reg[slot]   <= {`CHV_TAG_W{1'b0}};
      end else begin
        slot_state_reg[slot] <= slot_state_next[slot];
        slot_err_reg[slot]   <= slot_err_next[slot];
        slot_buf_reg[slot]   <= slot_buf_next[slot];
        if (jobq_push && jobq_push_slot == slot[SLOT_W-1:0]) begin
          slot_tag_reg[slot] <= jobq_push_tag;
        end
      end
    end
  end

  // packet tracking
  always @(posedge clk) begin
    if (!rst_n) begin
      packet_reg        <= 1'b0;
      packet_paired_reg <= 1'b0;
      packet_slot_reg   <= {SLOT_W{1'b0}};
      packet_buf_reg    <= 1'b0;
      beat_reg          <= {BEAT_W{1'b0}};
      stray_reg         <= 1'b0;
    end else begin
      stray_reg <= accept && first_beat && !match_found;
      if (accept) begin
        packet_reg <= !s_axis_tlast;
        beat_reg   <= beat_index + 1'b1;
        if (first_beat) begin
          packet_paired_reg <= match_found;
          packet_slot_reg   <= match_slot;
          packet_buf_reg    <= pick_buf;
        end
      end
    end
  end

  assign stray_pulse = stray_reg;

  // running job's buffer
  wire [STATE_W-1:0] head_state = slot_state_reg[jobq_head_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      run_buf_valid_reg <= 1'b0;
      run_buf_reg       <= 1'b0;
    end else if (job_start) begin
      run_buf_valid_reg <= (head_state == SLOT_READY) && !synd_release;
      run_buf_reg       <= slot_buf_reg[jobq_head_slot];
    end else if (synd_release) begin
      run_buf_valid_reg <= 1'b0;
    end
  end

  assign head_synd_ready = (head_state == SLOT_READY);
  assign head_synd_err   = slot_err_reg[jobq_head_slot];
  assign head_synd_buf   = slot_buf_reg[jobq_head_slot];

  // syndrome buffers
  always @(posedge clk) begin
    for (word = 0; word < SYND_WORDS; word = word + 1) begin
      if (beat_write && beat_index == word[BEAT_W-1:0]) begin
        if (beat_buf) begin
          synd_buf1_reg[word*64+:64] <= s_axis_tdata;
        end else begin
          synd_buf0_reg[word*64+:64] <= s_axis_tdata;
        end
      end
    end
  end

  assign synd_buf0 = synd_buf0_reg;
  assign synd_buf1 = synd_buf1_reg;

endmodule
