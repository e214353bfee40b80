`include "chv_defs.vh"

module chv_cnu #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    input wire clk,
    input wire rst_n,

    input wire [1:0] job_norm,
    input wire       pipe_adv_front,
    input wire       pipe_adv_back,

    // issue
    input wire                     is_valid,
    input wire [$clog2(W_MAX)-1:0] is_row,

    // decode
    input wire                             de_valid,
    input wire [        $clog2(W_MAX)-1:0] de_row,
    input wire [                LANES-1:0] de_lane_valid,
    input wire [LANES*$clog2(LANES/4)-1:0] de_lane_desc,
    input wire [     LANES*`CHV_POS_W-1:0] de_lane_pos,
    input wire [              LANES/4-1:0] de_desc_valid,

    // read
    input  wire                                                 rd_valid,
    input  wire [                            $clog2(W_MAX)-1:0] rd_row,
    input  wire                                                 rd_zero_r,
    input  wire                                                 rd_restore,
    input  wire [LANES+(LANES/4)*(2*`CHV_MAG_W+`CHV_POS_W)-1:0] rd_snap_cs,
    input  wire [                                  LANES/4-1:0] rd_desc_synd,
    output wire [                         LANES*`CHV_MSG_W-1:0] rd_r_old,

    // scan
    input wire                      sc_valid,
    input wire [LANES*`CHV_Q_W-1:0] sc_q,

    // write back
    input  wire                                                 wb_valid,
    input  wire [                            $clog2(W_MAX)-1:0] wb_row,
    input  wire                                                 wb_parity,
    output wire [                         LANES*`CHV_MSG_W-1:0] wb_r_new,
    output wire [LANES+(LANES/4)*(2*`CHV_MAG_W+`CHV_POS_W)-1:0] wb_cs_old
);

  `include "chv_params.vh"

  localparam MSG_W = `CHV_MSG_W;
  localparam MAG_W = `CHV_MAG_W;
  localparam Q_W = `CHV_Q_W;
  localparam POS_W = `CHV_POS_W;
  localparam [MAG_W-1:0] MAG_MAX = `CHV_MSG_MAX;

  // lanes of one check lie at most this far apart
  localparam SPAN = `CHV_MAX_WEIGHT - 1;
  localparam RIVALS = 2 * SPAN;
  localparam TREE_W = 1 << $clog2(RIVALS);

  // descriptor field of a check-state row, signs of every lane below the descriptors
  localparam CS_POS_LSB = 0;
  localparam CS_MIN2_LSB = POS_W;
  localparam CS_MIN1_LSB = POS_W + MAG_W;

  // normalized magnitude of a lane with its negation above it
  localparam PAIR_W = MSG_W + MAG_W;

  function [MSG_W-1:0] check_message;
    input sign;
    input [POS_W-1:0] lane_pos;
    input [CS_DESC_W-1:0] state;
    reg [MAG_W-1:0] magnitude;
    begin
      if (lane_pos == state[CS_POS_LSB+:POS_W]) begin
        magnitude = state[CS_MIN2_LSB+:MAG_W];
      end else begin
        magnitude = state[CS_MIN1_LSB+:MAG_W];
      end
      check_message = sign ? -{1'b0, magnitude} : {1'b0, magnitude};
    end
  endfunction

  // a lane that loses to exactly one rival holds the second minimum of its check
  function single_loss;
    input [TREE_W-1:0] losses;
    reg [TREE_W-1:0] any;
    reg [TREE_W-1:0] many;
    integer width;
    integer node;
    begin
      any  = losses;
      many = {TREE_W{1'b0}};
      for (width = TREE_W / 2; width >= 1; width = width / 2) begin
        for (node = 0; node < width; node = node + 1) begin
          many[node] = many[2*node] | many[2*node+1] | (any[2*node] & any[2*node+1]);
          any[node]  = any[2*node] | any[2*node+1];
        end
      end
      single_loss = any[0] & ~many[0];
    end
  endfunction

  function [MAG_W-1:0] normalize;
    input [1:0] code;
    input [MAG_W-1:0] magnitude;
    begin
      case (code)
        `CHV_NORM_1:   normalize = magnitude;
        `CHV_NORM_7_8: normalize = magnitude - (magnitude >> 3);
        `CHV_NORM_3_4: normalize = magnitude - (magnitude >> 2);
        `CHV_NORM_5_8: normalize = (magnitude >> 1) + (magnitude >> 3);
      endcase
    end
  endfunction

  function [PAIR_W-1:0] make_pair;
    input [MAG_W-1:0] magnitude;
    begin
      make_pair = {-{1'b0, magnitude}, magnitude};
    end
  endfunction

  genvar lane;
  genvar rival;
  integer                     i;
  integer                     d;

  // check-state memory
  wire                        state_rd_en;
  wire    [     CS_ROW_W-1:0] state_rd_data;
  wire                        state_wr_en;
  wire    [     CS_ROW_W-1:0] state_wr_data;

  // decode stage
  wire                        is_fwd_now;
  wire                        de_fwd_now;
  reg                         de_fwd_hit_reg;
  reg     [     CS_ROW_W-1:0] de_fwd_cs_reg;
  reg     [     CS_ROW_W-1:0] de_cs;

  // read stage
  reg     [        LANES-1:0] rd_lane_valid_reg;
  reg     [ LANES*DESC_W-1:0] rd_lane_desc_reg;
  reg     [  LANES*POS_W-1:0] rd_lane_pos_reg;
  reg     [          CPW-1:0] rd_desc_valid_reg;
  reg     [     CS_ROW_W-1:0] rd_cs_reg;
  reg     [     CS_ROW_W-1:0] rd_cs_used;
  wire                        rd_fwd_now;
  wire                        rd_fwd_data;
  wire    [        LANES-1:0] rd_lane_head;
  wire    [        LANES-1:0] rd_lane_keep;
  wire    [        LANES-1:0] rd_lane_single;

  // scan stage
  reg     [        LANES-1:0] sc_lane_keep_reg;
  reg     [        LANES-1:0] sc_lane_single_reg;
  reg     [ LANES*DESC_W-1:0] sc_lane_desc_reg;
  reg     [  LANES*POS_W-1:0] sc_lane_pos_reg;
  reg     [          CPW-1:0] sc_desc_synd_reg;
  reg     [     CS_ROW_W-1:0] sc_cs_old_reg;
  wire    [  LANES*MAG_W-1:0] sc_mag;
  wire    [  LANES*MAG_W-1:0] sc_norm;
  wire    [        MAG_W-1:0] sc_norm_none;
  wire    [ LANES*PAIR_W-1:0] sc_pair;
  wire    [       PAIR_W-1:0] sc_pair_none;
  wire    [        LANES-1:0] sc_lane_neg;
  reg     [   LANES*SPAN-1:0] sc_below_eq;
  reg     [ LANES*RIVALS-1:0] sc_same;
  reg     [ LANES*RIVALS-1:0] sc_loss;
  reg     [        LANES-1:0] sc_first;
  reg     [        LANES-1:0] sc_second;
  reg     [CPW*CS_DESC_W-1:0] sc_desc_state;
  reg     [          CPW-1:0] sc_desc_parity;
  wire    [          CPW-1:0] sc_desc_sign;
  wire    [  LANES*MSG_W-1:0] sc_lane_r;
  wire    [        LANES-1:0] sc_lane_sign;

  // write-back stage
  reg     [CPW*CS_DESC_W-1:0] wb_desc_state_reg;
  reg     [        LANES-1:0] wb_lane_sign_reg;
  reg     [  LANES*MSG_W-1:0] wb_lane_r_reg;
  reg     [     CS_ROW_W-1:0] wb_cs_old_reg;

  assign state_rd_en   = is_valid & pipe_adv_front;
  assign state_wr_en   = wb_valid & pipe_adv_back & ~wb_parity;
  assign state_wr_data = {wb_desc_state_reg, wb_lane_sign_reg};

  chv_ram_2p #(
      .DEPTH (W_MAX),
      .WIDTH (CS_ROW_W),
      .ADDR_W(ROW_W)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (state_rd_en),
      .rd_addr(is_row),
      .rd_data(state_rd_data),
      .wr_en  (state_wr_en),
      .wr_addr(wb_row),
      .wr_data(state_wr_data)
  );

  // The check-state row is read in IS and registered into RD, so that r_old starts at a
  // register. A row can be read again before its previous write lands (short tables, stalled
  // rows), so a write of the same row replaces the data in DE and in RD, from a register for a
  // write that met the read or came during a stall, and directly for a write in the cycle the
  // row leaves its stage.
  assign is_fwd_now  = state_wr_en & (wb_row == is_row);
  assign de_fwd_now  = state_wr_en & (wb_row == de_row);
  assign rd_fwd_now  = state_wr_en & (wb_row == rd_row);

  // The RD row takes the data of a same-row WB write without pipe_adv_back, which keeps the hold
  // decision off the r_old path. RD never advances while WB is held.
  assign rd_fwd_data = wb_valid & ~wb_parity & (wb_row == rd_row);

  always @(posedge clk) begin
    if (!rst_n) begin
      de_fwd_hit_reg <= 1'b0;
    end else if (pipe_adv_front) begin
      de_fwd_hit_reg <= is_fwd_now;
    end else if (de_fwd_now) begin
      de_fwd_hit_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pipe_adv_front ? is_fwd_now : de_fwd_now) begin
      de_fwd_cs_reg <= state_wr_data;
    end
  end

  always @* begin
    if (de_fwd_now) begin
      de_cs = state_wr_data;
    end else if (de_fwd_hit_reg) begin
      de_cs = de_fwd_cs_reg;
    end else begin
      de_cs = state_rd_data;
    end
  end

  // decode to read
  always @(posedge clk) begin
    if (de_valid & pipe_adv_front) begin
      rd_lane_valid_reg <= de_lane_valid;
      rd_lane_desc_reg  <= de_lane_desc;
      rd_lane_pos_reg   <= de_lane_pos;
      rd_desc_valid_reg <= de_desc_valid;
    end
  end

  always @(posedge clk) begin
    if (pipe_adv_front ? de_valid : rd_fwd_now) begin
      rd_cs_reg <= pipe_adv_front ? de_cs : state_wr_data;
    end
  end

  // check-state row of the RD row, an all-zero row decodes to r_old = 0 in every lane
  always @* begin
    if (rd_zero_r) begin
      rd_cs_used = {CS_ROW_W{1'b0}};
    end else if (rd_restore) begin
      rd_cs_used = rd_snap_cs;
    end else if (rd_fwd_data) begin
      rd_cs_used = state_wr_data;
    end else begin
      rd_cs_used = rd_cs_reg;
    end
  end

  // r_old per lane
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_rd_lane
      wire [   DESC_W-1:0] lane_desc;
      wire [CS_DESC_W-1:0] lane_state;

      assign lane_desc = rd_lane_desc_reg[lane*DESC_W+:DESC_W];
      assign lane_state = rd_cs_used[LANES+lane_desc*CS_DESC_W+:CS_DESC_W];
      assign rd_r_old[lane*MSG_W+:MSG_W] = check_message(
          rd_cs_used[lane], rd_lane_pos_reg[lane*POS_W+:POS_W], lane_state
      );
    end
  endgenerate

  // segment bounds
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bounds
      wire [DESC_W-1:0] lane_desc;
      wire              last;

      assign lane_desc = rd_lane_desc_reg[lane*DESC_W+:DESC_W];

      if (lane == 0) begin : g_first
        assign rd_lane_head[lane] = 1'b1;
      end else begin : g_inner
        assign rd_lane_head[lane] = lane_desc != rd_lane_desc_reg[(lane-1)*DESC_W+:DESC_W];
      end

      if (lane == LANES - 1) begin : g_top
        assign last = 1'b1;
      end else begin : g_lower
        assign last = ~rd_lane_valid_reg[lane+1] | rd_lane_head[lane+1];
      end

      assign rd_lane_keep[lane]   = rd_lane_valid_reg[lane] & rd_desc_valid_reg[lane_desc];
      assign rd_lane_single[lane] = rd_lane_keep[lane] & rd_lane_head[lane] & last;
    end
  endgenerate

  // read to scan
  always @(posedge clk) begin
    if (rd_valid & pipe_adv_front) begin
      sc_lane_keep_reg   <= rd_lane_keep;
      sc_lane_single_reg <= rd_lane_single;
      sc_lane_desc_reg <= rd_lane_desc_reg;
      sc_lane_pos_reg  <= rd_lane_pos_reg;
      sc_desc_synd_reg <= rd_desc_synd;
      sc_cs_old_reg    <= rd_cs_used;
    end
  end

  // lane magnitudes of sat6(Q), the clamp in parallel with a negation of the low bits
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_leaf
      wire [  Q_W-1:0] q;
      wire [MAG_W-1:0] low;
      wire             over;

      assign q = sc_q[lane*Q_W+:Q_W];
      assign low = q[Q_W-1] ? -q[MAG_W-1:0] : q[MAG_W-1:0];
      assign over = q[Q_W-1] ? ((q[Q_W-1:MAG_W] != {(Q_W - MAG_W) {1'b1}}) || (q[MAG_W-1:0] == 0)) :
          (q[Q_W-1:MAG_W] != 0);
      assign sc_lane_neg[lane] = q[Q_W-1];
      assign sc_mag[lane*MAG_W+:MAG_W] = over ? MAG_MAX : low;
      assign sc_norm[lane*MAG_W+:MAG_W] = normalize(job_norm, sc_mag[lane*MAG_W+:MAG_W]);
      assign sc_pair[lane*PAIR_W+:PAIR_W] = make_pair(sc_norm[lane*MAG_W+:MAG_W]);
    end
  endgenerate

  // Every lane is compared with each lane up to SPAN away in a single level, because the scan
  // sits in the posterior loop. The lower lane wins a tie, which keeps the lowest position.
  // Rival r of lane k is lane k - SPAN + r below it and lane k - SPAN + 1 + r above it.
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      for (d = 1; d <= SPAN; d = d + 1) begin
        if (i + d < LANES) begin
          sc_below_eq[i*SPAN+d-1] = sc_mag[i*MAG_W+:MAG_W] <= sc_mag[(i+d)*MAG_W+:MAG_W];
        end else begin
          sc_below_eq[i*SPAN+d-1] = 1'b0;
        end
      end
    end
  end

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      for (d = 1; d <= SPAN; d = d + 1) begin
        if (i >= d) begin
          sc_same[i*RIVALS+SPAN-d] = sc_lane_keep_reg[i-d] &&
              (sc_lane_desc_reg[(i-d)*DESC_W+:DESC_W] == sc_lane_desc_reg[i*DESC_W+:DESC_W]);
          sc_loss[i*RIVALS+SPAN-d] = sc_same[i*RIVALS+SPAN-d] & sc_below_eq[(i-d)*SPAN+d-1];
        end else begin
          sc_same[i*RIVALS+SPAN-d] = 1'b0;
          sc_loss[i*RIVALS+SPAN-d] = 1'b0;
        end
        if (i + d < LANES) begin
          sc_same[i*RIVALS+SPAN-1+d] = sc_lane_keep_reg[i+d] &&
              (sc_lane_desc_reg[(i+d)*DESC_W+:DESC_W] == sc_lane_desc_reg[i*DESC_W+:DESC_W]);
          sc_loss[i*RIVALS+SPAN-1+d] = sc_same[i*RIVALS+SPAN-1+d] & ~sc_below_eq[i*SPAN+d-1];
        end else begin
          sc_same[i*RIVALS+SPAN-1+d] = 1'b0;
          sc_loss[i*RIVALS+SPAN-1+d] = 1'b0;
        end
      end
      sc_first[i] = sc_lane_keep_reg[i] & ~|sc_loss[i*RIVALS+:RIVALS];
      sc_second[i] = sc_lane_keep_reg[i] &
          single_loss({{(TREE_W - RIVALS) {1'b0}}, sc_loss[i*RIVALS+:RIVALS]});
    end
  end

  // The check state takes the normalized magnitudes of the first and second lane of each
  // descriptor, which keeps the normalization off the same-row forward in the posterior loop. The
  // lanes of descriptor d lie between lane d and lane 16d+15, because every check has a weight
  // of 1 to 16.
  always @* begin
    sc_desc_state  = {(CPW * CS_DESC_W) {1'b0}};
    sc_desc_parity = {CPW{1'b0}};
    for (d = 0; d < CPW; d = d + 1) begin
      for (i = d; (i < LANES) && (i < (d + 1) * `CHV_MAX_WEIGHT); i = i + 1) begin
        if (sc_lane_keep_reg[i] && (sc_lane_desc_reg[i*DESC_W+:DESC_W] == d[DESC_W-1:0])) begin
          if (sc_first[i]) begin
            sc_desc_state[d*CS_DESC_W+CS_MIN1_LSB+:MAG_W] =
                sc_desc_state[d*CS_DESC_W+CS_MIN1_LSB+:MAG_W] | sc_norm[i*MAG_W+:MAG_W];
            sc_desc_state[d*CS_DESC_W+CS_POS_LSB+:POS_W] =
                sc_desc_state[d*CS_DESC_W+CS_POS_LSB+:POS_W] | sc_lane_pos_reg[i*POS_W+:POS_W];
          end
          if (sc_second[i]) begin
            sc_desc_state[d*CS_DESC_W+CS_MIN2_LSB+:MAG_W] =
                sc_desc_state[d*CS_DESC_W+CS_MIN2_LSB+:MAG_W] | sc_norm[i*MAG_W+:MAG_W];
          end
          // A check of weight one has no second lane, so norm(31) is ORed in. An assignment would
          // chain a select through every lane of the descriptor.
          if (sc_lane_single_reg[i]) begin
            sc_desc_state[d*CS_DESC_W+CS_MIN2_LSB+:MAG_W] =
                sc_desc_state[d*CS_DESC_W+CS_MIN2_LSB+:MAG_W] | sc_norm_none;
          end
          sc_desc_parity[d] = sc_desc_parity[d] ^ sc_lane_neg[i];
        end
      end
    end
  end

  assign sc_desc_sign = sc_desc_synd_reg ^ sc_desc_parity;

  // a check of weight one leaves the largest magnitude to its lane
  assign sc_norm_none = normalize(job_norm, MAG_MAX);
  assign sc_pair_none = make_pair(sc_norm_none);

  // r_new takes the first lane of the check, or the second for the first lane itself
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sc_lane
      wire [       DESC_W-1:0] lane_desc;
      wire [RIVALS*PAIR_W-1:0] candidate;
      reg  [       PAIR_W-1:0] others;

      for (rival = 0; rival < RIVALS; rival = rival + 1) begin : g_rival
        localparam OTHER = (rival < SPAN) ? lane - SPAN + rival : lane - SPAN + 1 + rival;

        if ((OTHER >= 0) && (OTHER < LANES)) begin : g_inside
          wire pick;

          assign pick = sc_same[lane*RIVALS+rival] &
              (sc_first[lane] ? sc_second[OTHER] : sc_first[OTHER]);
          assign candidate[rival*PAIR_W+:PAIR_W] =
              pick ? sc_pair[OTHER*PAIR_W+:PAIR_W] : {PAIR_W{1'b0}};
        end else begin : g_outside
          assign candidate[rival*PAIR_W+:PAIR_W] = {PAIR_W{1'b0}};
        end
      end

      always @* begin
        others = sc_lane_single_reg[lane] ? sc_pair_none : {PAIR_W{1'b0}};
        for (i = 0; i < RIVALS; i = i + 1) begin
          others = others | candidate[i*PAIR_W+:PAIR_W];
        end
      end

      assign lane_desc = sc_lane_desc_reg[lane*DESC_W+:DESC_W];
      assign sc_lane_sign[lane] = sc_desc_sign[lane_desc] ^ sc_lane_neg[lane];
      assign sc_lane_r[lane*MSG_W+:MSG_W] = sc_lane_sign[lane] ?
          others[MAG_W+:MSG_W] : {1'b0, others[MAG_W-1:0]};
    end
  endgenerate

  // scan to write back, r_new leaves a register to keep the posterior loop short
  always @(posedge clk) begin
    if (sc_valid & pipe_adv_back) begin
      wb_desc_state_reg <= sc_desc_state;
      wb_lane_sign_reg  <= sc_lane_sign;
      wb_lane_r_reg     <= sc_lane_r;
      wb_cs_old_reg     <= sc_cs_old_reg;
    end
  end

  assign wb_r_new  = wb_lane_r_reg;
  assign wb_cs_old = wb_cs_old_reg;

endmodule
