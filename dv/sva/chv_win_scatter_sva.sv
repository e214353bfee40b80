`default_nettype none
`include "chv_win_defs.vh"

module chv_win_scatter_sva (
    input wire clk,
    input wire rst_n,

    input wire [              63:0] s_axis_res_tdata,
    input wire [`CHV_WIN_TAG_W-1:0] s_axis_res_tuser,
    input wire                      s_axis_res_tlast,
    input wire                      s_axis_res_tvalid,
    input wire                      s_axis_res_tready,

    input wire                       job_live,
    input wire [ `CHV_WIN_TAG_W-1:0] job_tag,
    input wire [   `CHV_WIN_W_W-1:0] job_commit,
    input wire [`CHV_WIN_VARS_W-1:0] cfg_vars,

    input wire                             header_accept,
    input wire                             res_header,
    input wire                             res_done,
    input wire                             res_corrected,
    input wire [     `CHV_WIN_CAUSE_W-1:0] res_cause,
    input wire [`CHV_WIN_RES_STATUS_W-1:0] res_status,
    input wire                             res_stale,
    input wire [       `CHV_WIN_TAG_W-1:0] res_stale_tag,

    input wire                        update_toggle,
    input wire [`CHV_WIN_QUBIT_W-1:0] update_index,
    input wire                        boundary_toggle,
    input wire [  `CHV_WIN_CHK_W-1:0] boundary_index,

    input wire                           map_rd_en,
    input wire [`CHV_WIN_MAP_ADDR_W-1:0] map_rd_addr,
    input wire [                   63:0] map_rd_data,

    input wire [               63:0] hold_reg,
    input wire [`CHV_WIN_BEAT_W-1:0] hold_beat_reg
);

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

  wire take = s_axis_res_tvalid && s_axis_res_tready;
  wire [31:0] correction_beats = (32'(cfg_vars) + 32'd63) / 32'd64;

  // packet model
  logic in_packet;
  logic result;
  logic [31:0] beat;
  logic follows;
  logic [3:0] status;
  logic bad_format;
  logic outcome_owed;
  logic [7:0] outcome_cause;
  logic [7:0] first_tag;

  wire first = !in_packet;
  wire match = first && job_live && (s_axis_res_tuser == job_tag);
  wire [31:0] result_beats = follows ? 32'd2 + correction_beats : 32'd2;
  wire         correction = in_packet && result && follows && beat >= 32'd2 &&
      beat < 32'd2 + correction_beats;

  function automatic [7:0] judge(input logic bad, input logic [3:0] code, input logic corr);
    if (bad) judge = `CHV_WIN_CAUSE_RESULT_FORMAT;
    else if (code == `CHV_WIN_DEC_REJECTED) judge = `CHV_WIN_CAUSE_REJECTED;
    else if (!corr) judge = `CHV_WIN_CAUSE_NO_CORRECTION;
    else judge = `CHV_WIN_CAUSE_NONE;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
      result <= 1'b0;
      beat <= 32'd0;
      outcome_owed <= 1'b0;
    end else begin
      if (res_done) begin
        outcome_owed <= 1'b0;
      end
      if (take) begin
        if (first) begin
          result <= match;
          first_tag <= s_axis_res_tuser;
          beat <= 32'd1;
          in_packet <= !s_axis_res_tlast;

          // a stale packet can arrive before the outcome is out, so only a result loads these
          if (match) begin
            follows <= s_axis_res_tdata[`CHV_WIN_RES_CORR_BIT];
            status <= s_axis_res_tdata[`CHV_WIN_RES_STATUS_LSB+:4];
            bad_format <= s_axis_res_tlast ||
                (s_axis_res_tdata[`CHV_WIN_RES_STATUS_LSB+:4] > `CHV_WIN_DEC_REJECTED);
          end
          if (match && s_axis_res_tlast) begin
            outcome_owed  <= 1'b1;
            outcome_cause <= `CHV_WIN_CAUSE_RESULT_FORMAT;
          end
        end else begin
          beat <= beat + 32'd1;
          if (s_axis_res_tlast) begin
            in_packet <= 1'b0;
            if (result) begin
              outcome_owed <= 1'b1;
              outcome_cause <= judge(bad_format || (beat != result_beats - 32'd1), status, follows);
            end
          end
        end
      end
    end
  end

  // correction beat index and the bits below N
  logic [63:0] beat_mask;
  logic [31:0] correction_index;

  always_comb begin
    correction_index = beat - 32'd2;
    for (int i = 0; i < 64; i++) begin
      beat_mask[i] = (64 * correction_index + 32'(i)) < 32'(cfg_vars);
    end
  end

  // lowest set bit of the holding register
  logic [5:0] lowest;

  always_comb begin
    lowest = 6'd0;
    for (int i = 63; i >= 0; i--) begin
      if (hold_reg[i]) begin
        lowest = 6'(i);
      end
    end
  end

  // map entry of the read two cycles back
  logic lookup;
  logic lookup_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup <= 1'b0;
    end else begin
      lookup <= map_rd_en;
      lookup_half <= lowest[0];
    end
  end

  wire [31:0] entry = lookup_half ? map_rd_data[63:32] : map_rd_data[31:0];
  wire [1:0] kind = entry[`CHV_WIN_KIND_LSB+:`CHV_WIN_KIND_W];
  wire [4:0] round = 5'(entry[`CHV_WIN_MAP_ROUND_LSB+:`CHV_WIN_MAP_ROUND_W]);
  wire [11:0] index = entry[`CHV_WIN_MAP_INDEX_LSB+:`CHV_WIN_MAP_INDEX_W];
  wire want_update = lookup && kind == `CHV_WIN_KIND_DATA && round < job_commit;
  wire want_boundary = lookup && kind == `CHV_WIN_KIND_MEAS && round == job_commit - 5'd1;

  // quiet in reset and the cycle after
  quiet_after_reset :
  assert property (@(posedge clk) reset_edge |-> !s_axis_res_tready);

  // ready from registers alone, low while more than one set bit is left
  ready_rule :
  assert property (settled |-> s_axis_res_tready == ($countones(hold_reg) <= 1));

  // tag match only for a live job
  header_for_live_job :
  assert property (settled |-> res_header == $past(take && match));

  accept_is_match :
  assert property (header_accept == (take && match));

  no_match_when_dead :
  assert property (res_header |-> $past(job_live));

  // correction beats enter the walk masked to N
  beat_held :
  assert property (take && correction |=> hold_reg == $past(
      s_axis_res_tdata & beat_mask
  ) && hold_beat_reg == $past(
      correction_index[`CHV_WIN_BEAT_W-1:0]
  ));

  walk_clears_lowest :
  assert property (settled && !(take && correction) |=> hold_reg == ($past(
      hold_reg
  ) & ($past(
      hold_reg
  ) - 64'd1)));

  one_read_per_bit :
  assert property (map_rd_en == (hold_reg != 64'd0));

  read_address :
  assert property (map_rd_en |-> map_rd_addr == {hold_beat_reg, lowest[5:1]});

  // toggles from the entry decode
  update_decode :
  assert property (settled |=> update_toggle == $past(
      want_update
  ) && (!update_toggle || update_index == $past(
      index[`CHV_WIN_QUBIT_W-1:0]
  )));

  boundary_decode :
  assert property (settled |=> boundary_toggle == $past(
      want_boundary
  ) && (!boundary_toggle || boundary_index == $past(
      index[`CHV_WIN_CHK_W-1:0]
  )));

  // the outcome in the order of the decision table, after the last toggle
  outcome_cause_rule :
  assert property (res_done |-> outcome_owed && res_cause == outcome_cause &&
      res_corrected == (outcome_cause == `CHV_WIN_CAUSE_NONE));

  outcome_after_walk :
  assert property (res_done |-> hold_reg == 64'd0 && !lookup);

  outcome_status :
  assert property (res_done |-> res_status == status);

  outcome_once :
  assert property (res_done |=> !res_done);

  // stale packets, counted at their last beat
  stale_at_last_beat :
  assert property (settled |-> res_stale == $past(
      take && s_axis_res_tlast && (first ? !match : !result)
  ));

  stale_tag :
  assert property (res_stale |-> res_stale_tag == first_tag);

  covers_long_result :
  cover property (take && !first && result && beat >= result_beats);

  covers_short_result :
  cover property (take && s_axis_res_tlast && !first && result && beat < result_beats - 32'd1);

  covers_many_bits :
  cover property ($countones(hold_reg) > 3);

  covers_boundary :
  cover property (boundary_toggle);

endmodule

`default_nettype wire
