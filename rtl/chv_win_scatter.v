`include "chv_win_defs.vh"

module chv_win_scatter (
    input wire clk,
    input wire rst_n,

    // results from the decoder
    input  wire [              63:0] s_axis_res_tdata,
    input  wire [`CHV_WIN_TAG_W-1:0] s_axis_res_tuser,
    input  wire                      s_axis_res_tlast,
    input  wire                      s_axis_res_tvalid,
    output wire                      s_axis_res_tready,

    // outstanding job
    input wire                       job_live,
    input wire [ `CHV_WIN_TAG_W-1:0] job_tag,
    input wire [   `CHV_WIN_W_W-1:0] job_commit,
    input wire [`CHV_WIN_VARS_W-1:0] cfg_vars,

    // outcome
    output wire                             header_accept,
    output wire                             res_header,
    output wire                             res_done,
    output wire                             res_corrected,
    output wire [     `CHV_WIN_CAUSE_W-1:0] res_cause,
    output wire [`CHV_WIN_RES_STATUS_W-1:0] res_status,
    output wire [       `CHV_WIN_ERR_W-1:0] res_err,
    output wire [      `CHV_WIN_ITER_W-1:0] res_iter,
    output wire [    `CHV_WIN_TRIALS_W-1:0] res_trials,
    output wire [    `CHV_WIN_BEST_U_W-1:0] res_best_u,
    output wire                             res_stale,
    output wire [       `CHV_WIN_TAG_W-1:0] res_stale_tag,

    // toggles
    output wire                        update_toggle,
    output wire [`CHV_WIN_QUBIT_W-1:0] update_index,
    output wire                        boundary_toggle,
    output wire [  `CHV_WIN_CHK_W-1:0] boundary_index,

    // map
    output wire                           map_rd_en,
    output wire [`CHV_WIN_MAP_ADDR_W-1:0] map_rd_addr,
    input  wire [                   63:0] map_rd_data
);

  localparam TAG_W = `CHV_WIN_TAG_W;
  localparam W_W = `CHV_WIN_W_W;
  localparam VARS_W = `CHV_WIN_VARS_W;
  localparam BEAT_W = `CHV_WIN_BEAT_W;
  localparam COUNT_W = VARS_W - 6;
  localparam STATUS_W = `CHV_WIN_RES_STATUS_W;
  localparam [VARS_W-1:0] BEAT_VARS = 64;

  // packet phases
  localparam [2:0] PK_FIRST = 3'd0;
  localparam [2:0] PK_HEADER = 3'd1;
  localparam [2:0] PK_CORRECTION = 3'd2;
  localparam [2:0] PK_EXTRA = 3'd3;
  localparam [2:0] PK_STALE = 3'd4;

  reg     [                  2:0] packet_reg;
  reg                             format_bad_reg;
  reg                             follows_reg;
  reg     [         STATUS_W-1:0] status_reg;
  reg     [   `CHV_WIN_ERR_W-1:0] err_reg;
  reg     [  `CHV_WIN_ITER_W-1:0] iter_reg;
  reg     [`CHV_WIN_TRIALS_W-1:0] trials_reg;
  reg     [`CHV_WIN_BEST_U_W-1:0] best_u_reg;
  reg                             header_reg;
  reg                             finish_reg;
  reg                             done_reg;
  reg                             corrected_reg;
  reg     [ `CHV_WIN_CAUSE_W-1:0] cause_reg;
  reg                             stale_reg;
  reg     [            TAG_W-1:0] stale_tag_reg;

  // correction beats
  reg     [          COUNT_W-1:0] beats_left_reg;
  reg     [           VARS_W-1:0] vars_left_reg;
  reg     [           BEAT_W-1:0] beat_reg;
  reg     [                 63:0] hold_reg;
  reg     [           BEAT_W-1:0] hold_beat_reg;

  // map lookup
  reg                             lookup_reg;
  reg                             lookup_half_reg;
  reg                             update_toggle_reg;
  reg     [ `CHV_WIN_QUBIT_W-1:0] update_index_reg;
  reg                             boundary_toggle_reg;
  reg     [   `CHV_WIN_CHK_W-1:0] boundary_index_reg;

  // Set-bit walk, lowest first, in eight groups of eight bits. The groups keep
  // every priority chain eight long, which synthesis would otherwise lay out
  // as one ripple through all 64 bits.
  reg     [                  7:0] group_any;
  reg     [                  7:0] group_first;
  reg     [                 63:0] lowest;
  reg     [                  5:0] lowest_index;
  wire    [                 63:0] rest;
  integer                         group;
  integer                         bit_index;

  always @* begin
    for (group = 0; group < 8; group = group + 1) begin
      group_any[group] = |hold_reg[8*group+:8];
    end
    for (group = 0; group < 8; group = group + 1) begin
      group_first[group] = group_any[group];
      for (bit_index = 0; bit_index < group; bit_index = bit_index + 1) begin
        group_first[group] = group_first[group] & ~group_any[bit_index];
      end
    end
    for (group = 0; group < 8; group = group + 1) begin
      for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
        lowest[8*group+bit_index] = group_first[group] & hold_reg[8*group+bit_index] &
            ~|(hold_reg[8*group+:8] & ((8'd1 << bit_index) - 8'd1));
      end
    end
  end

  always @* begin
    lowest_index = 6'd0;
    for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
      lowest_index = lowest_index | ({6{lowest[bit_index]}} & bit_index[5:0]);
    end
  end

  assign rest = hold_reg & ~lowest;

  // ready for the next beat, registered: at most one set bit left in the next cycle
  function automatic [1:0] count_to_three;
    input [63:0] bits;
    reg [1:0] level[0:126];
    reg [2:0] sum;
    integer node;
    begin
      for (node = 0; node < 64; node = node + 1) begin
        level[63+node] = {1'b0, bits[node]};
      end
      for (node = 62; node >= 0; node = node - 1) begin
        sum = {1'b0, level[2*node+1]} + {1'b0, level[2*node+2]};
        level[node] = sum[2] ? 2'd3 : sum[1:0];
      end
      count_to_three = level[0];
    end
  endfunction

  wire [63:0] hold_next;
  wire [63:0] beat_bits;
  wire next_many;
  reg tready_reg;

  // beats, one a cycle unless more than one set bit is left to walk
  wire tready = tready_reg;
  wire fire = s_axis_res_tvalid & tready;
  wire first = (packet_reg == PK_FIRST);
  wire match = job_live & (s_axis_res_tuser == job_tag);
  wire [STATUS_W-1:0] beat_status = s_axis_res_tdata[`CHV_WIN_RES_STATUS_LSB+:STATUS_W];
  wire beat_follows = s_axis_res_tdata[`CHV_WIN_RES_CORR_BIT];
  wire correction_beat = fire & (packet_reg == PK_CORRECTION);
  wire last_correction = (beats_left_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1});
  wire [COUNT_W-1:0] correction_beats = cfg_vars[VARS_W-1:6] + {{(COUNT_W - 1) {1'b0}}, |cfg_vars[5:0]};

  // bits at or above N are dropped
  reg [63:0] vars_mask;
  integer mask_bit;

  always @* begin
    for (mask_bit = 0; mask_bit < 64; mask_bit = mask_bit + 1) begin
      vars_mask[mask_bit] = (|vars_left_reg[VARS_W-1:6]) || (mask_bit < vars_left_reg[5:0]);
    end
  end

  // packet framing and header
  always @(posedge clk) begin
    if (!rst_n) begin
      packet_reg <= PK_FIRST;
      format_bad_reg <= 1'b0;
      follows_reg <= 1'b0;
      header_reg <= 1'b0;
      finish_reg <= 1'b0;
      stale_reg <= 1'b0;
      beats_left_reg <= {COUNT_W{1'b0}};
      vars_left_reg <= {VARS_W{1'b0}};
      beat_reg <= {BEAT_W{1'b0}};
    end else begin
      header_reg <= 1'b0;
      stale_reg  <= 1'b0;
      if (done_reg) begin
        finish_reg <= 1'b0;
      end

      if (fire) begin
        case (packet_reg)
          PK_FIRST: begin
            if (match) begin
              header_reg <= 1'b1;
              follows_reg <= beat_follows;
              format_bad_reg <= s_axis_res_tlast || (beat_status > `CHV_WIN_DEC_REJECTED);
              if (s_axis_res_tlast) begin
                finish_reg <= 1'b1;
              end else begin
                packet_reg <= PK_HEADER;
              end
            end else if (s_axis_res_tlast) begin
              stale_reg <= 1'b1;
            end else begin
              packet_reg <= PK_STALE;
            end
          end
          PK_HEADER: begin
            beats_left_reg <= correction_beats;
            vars_left_reg <= cfg_vars;
            beat_reg <= {BEAT_W{1'b0}};
            if (s_axis_res_tlast) begin
              format_bad_reg <= format_bad_reg | follows_reg;
              finish_reg <= 1'b1;
              packet_reg <= PK_FIRST;
            end else if (follows_reg) begin
              packet_reg <= PK_CORRECTION;
            end else begin
              format_bad_reg <= 1'b1;
              packet_reg <= PK_EXTRA;
            end
          end
          PK_CORRECTION: begin
            beats_left_reg <= beats_left_reg - 1'b1;
            vars_left_reg <= vars_left_reg - BEAT_VARS;
            beat_reg <= beat_reg + 1'b1;
            if (s_axis_res_tlast) begin
              format_bad_reg <= format_bad_reg | ~last_correction;
              finish_reg <= 1'b1;
              packet_reg <= PK_FIRST;
            end else if (last_correction) begin
              format_bad_reg <= 1'b1;
              packet_reg <= PK_EXTRA;
            end
          end
          PK_EXTRA: begin
            if (s_axis_res_tlast) begin
              finish_reg <= 1'b1;
              packet_reg <= PK_FIRST;
            end
          end
          default: begin
            if (s_axis_res_tlast) begin
              stale_reg  <= 1'b1;
              packet_reg <= PK_FIRST;
            end
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= {STATUS_W{1'b0}};
      err_reg <= {`CHV_WIN_ERR_W{1'b0}};
      iter_reg <= {`CHV_WIN_ITER_W{1'b0}};
      trials_reg <= {`CHV_WIN_TRIALS_W{1'b0}};
      best_u_reg <= {`CHV_WIN_BEST_U_W{1'b0}};
      stale_tag_reg <= {TAG_W{1'b0}};
    end else if (fire && first) begin
      if (match) begin
        status_reg <= beat_status;
        err_reg <= s_axis_res_tdata[`CHV_WIN_RES_ERR_LSB+:`CHV_WIN_ERR_W];
        iter_reg <= s_axis_res_tdata[`CHV_WIN_RES_ITER_LSB+:`CHV_WIN_ITER_W];
        trials_reg <= s_axis_res_tdata[`CHV_WIN_RES_TRIALS_LSB+:`CHV_WIN_TRIALS_W];
        best_u_reg <= s_axis_res_tdata[`CHV_WIN_RES_BEST_U_LSB+:`CHV_WIN_BEST_U_W];
      end else begin
        stale_tag_reg <= s_axis_res_tuser;
      end
    end
  end

  // walk and map reads
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= 64'd0;
      hold_beat_reg <= {BEAT_W{1'b0}};
      lookup_reg <= 1'b0;
      lookup_half_reg <= 1'b0;
      tready_reg <= 1'b0;
    end else begin
      lookup_reg <= |hold_reg;
      lookup_half_reg <= lowest_index[0];
      hold_reg <= hold_next;
      tready_reg <= ~next_many;
      if (correction_beat) begin
        hold_beat_reg <= beat_reg;
      end
    end
  end

  assign beat_bits = s_axis_res_tdata & vars_mask;
  assign hold_next = correction_beat ? beat_bits : rest;
  assign next_many = correction_beat ? (count_to_three(
      beat_bits
  ) >= 2'd2) : (count_to_three(
      hold_reg
  ) == 2'd3);

  assign map_rd_en = |hold_reg;
  assign map_rd_addr = {hold_beat_reg, lowest_index[5:1]};

  // entry decode and toggles
  wire [31:0] entry = lookup_half_reg ? map_rd_data[63:32] : map_rd_data[31:0];
  wire [`CHV_WIN_KIND_W-1:0] kind = entry[`CHV_WIN_KIND_LSB+:`CHV_WIN_KIND_W];
  wire [`CHV_WIN_MAP_ROUND_W-1:0] round = entry[`CHV_WIN_MAP_ROUND_LSB+:`CHV_WIN_MAP_ROUND_W];
  wire [`CHV_WIN_MAP_INDEX_W-1:0] index = entry[`CHV_WIN_MAP_INDEX_LSB+:`CHV_WIN_MAP_INDEX_W];
  wire [W_W-1:0] round_wide = {{(W_W - `CHV_WIN_MAP_ROUND_W) {1'b0}}, round};

  always @(posedge clk) begin
    if (!rst_n) begin
      update_toggle_reg <= 1'b0;
      boundary_toggle_reg <= 1'b0;
      update_index_reg <= {`CHV_WIN_QUBIT_W{1'b0}};
      boundary_index_reg <= {`CHV_WIN_CHK_W{1'b0}};
    end else begin
      update_toggle_reg <= lookup_reg && (kind == `CHV_WIN_KIND_DATA) && (round_wide < job_commit);
      boundary_toggle_reg <= lookup_reg && (kind == `CHV_WIN_KIND_MEAS) &&
          (round_wide == job_commit - 1'b1);
      update_index_reg <= index[`CHV_WIN_QUBIT_W-1:0];
      boundary_index_reg <= index[`CHV_WIN_CHK_W-1:0];
    end
  end

  // outcome, once the last toggle is out
  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg <= 1'b0;
      corrected_reg <= 1'b0;
      cause_reg <= `CHV_WIN_CAUSE_NONE;
    end else begin
      done_reg <= finish_reg & ~done_reg & ~|hold_reg;
      if (format_bad_reg) begin
        corrected_reg <= 1'b0;
        cause_reg <= `CHV_WIN_CAUSE_RESULT_FORMAT;
      end else if (status_reg == `CHV_WIN_DEC_REJECTED) begin
        corrected_reg <= 1'b0;
        cause_reg <= `CHV_WIN_CAUSE_REJECTED;
      end else if (!follows_reg) begin
        corrected_reg <= 1'b0;
        cause_reg <= `CHV_WIN_CAUSE_NO_CORRECTION;
      end else begin
        corrected_reg <= 1'b1;
        cause_reg <= `CHV_WIN_CAUSE_NONE;
      end
    end
  end

  // map fields that the toggles do not use
  wire unused_entry;

  assign unused_entry = ^{entry[31:28], entry[15:12], entry[7:2], index};

  assign s_axis_res_tready = tready;
  assign header_accept = fire & first & match;
  assign res_header = header_reg;
  assign res_done = done_reg;
  assign res_corrected = corrected_reg;
  assign res_cause = cause_reg;
  assign res_status = status_reg;
  assign res_err = err_reg;
  assign res_iter = iter_reg;
  assign res_trials = trials_reg;
  assign res_best_u = best_u_reg;
  assign res_stale = stale_reg;
  assign res_stale_tag = stale_tag_reg;
  assign update_toggle = update_toggle_reg;
  assign update_index = update_index_reg;
  assign boundary_toggle = boundary_toggle_reg;
  assign boundary_index = boundary_index_reg;

endmodule
