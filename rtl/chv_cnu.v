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
    input wire                        sc_valid,
    input wire [LANES*`CHV_MSG_W-1:0] sc_msg,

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
  localparam POS_W = `CHV_POS_W;
  localparam [MAG_W-1:0] MAG_MAX = `CHV_MSG_MAX;

  // segments never exceed the largest check weight, so this many levels cover a check
  localparam SCAN_LEVELS = $clog2(`CHV_MAX_WEIGHT);

  // descriptor field of a check-state row, signs of every lane below the descriptors
  localparam CS_POS_LSB = 0;
  localparam CS_MIN2_LSB = POS_W;
  localparam CS_MIN1_LSB = POS_W + MAG_W;

  // scan node, the descriptor field with the sign parity below it
  localparam NODE_W = CS_DESC_W + 1;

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

  // the lower span wins a tie, which keeps the lowest position
  function [NODE_W-1:0] merge_nodes;
    input [NODE_W-1:0] low;
    input [NODE_W-1:0] high;
    reg [MAG_W-1:0] low_min1;
    reg [MAG_W-1:0] low_min2;
    reg [MAG_W-1:0] high_min1;
    reg [MAG_W-1:0] high_min2;
    reg [MAG_W-1:0] low_second;
    reg [MAG_W-1:0] high_second;
    reg             parity;
    begin
      low_min1    = low[1+CS_MIN1_LSB+:MAG_W];
      low_min2    = low[1+CS_MIN2_LSB+:MAG_W];
      high_min1   = high[1+CS_MIN1_LSB+:MAG_W];
      high_min2   = high[1+CS_MIN2_LSB+:MAG_W];
      low_second  = (low_min2 <= high_min1) ? low_min2 : high_min1;
      high_second = (low_min1 <= high_min2) ? low_min1 : high_min2;
      parity      = low[0] ^ high[0];
      if (low_min1 <= high_min1) begin
        merge_nodes = {low_min1, low_second, low[1+CS_POS_LSB+:POS_W], parity};
      end else begin
        merge_nodes = {high_min1, high_second, high[1+CS_POS_LSB+:POS_W], parity};
      end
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

  genvar lane;
  genvar desc;
  integer                     i;
  integer                     d;
  integer                     level;

  // check-state memory
  wire                        state_rd_en;
  wire    [     CS_ROW_W-1:0] state_rd_data;
  wire                        state_wr_en;
  wire    [     CS_ROW_W-1:0] state_wr_data;

  // read stage
  reg     [        LANES-1:0] rd_lane_valid_reg;
  reg     [ LANES*DESC_W-1:0] rd_lane_desc_reg;
  reg     [  LANES*POS_W-1:0] rd_lane_pos_reg;
  reg     [          CPW-1:0] rd_desc_valid_reg;
  reg                         rd_fwd_hit_reg;
  reg     [     CS_ROW_W-1:0] rd_fwd_cs_reg;
  reg     [     CS_ROW_W-1:0] rd_cs_used;
  wire                        rd_fwd_now;
  wire                        de_fwd_now;
  wire    [        LANES-1:0] rd_lane_head;
  wire    [        LANES-1:0] rd_lane_end;

  // scan stage
  reg     [        LANES-1:0] sc_lane_head_reg;
  reg     [        LANES-1:0] sc_lane_end_reg;
  reg     [ LANES*DESC_W-1:0] sc_lane_desc_reg;
  reg     [  LANES*POS_W-1:0] sc_lane_pos_reg;
  reg     [          CPW-1:0] sc_desc_synd_reg;
  reg     [     CS_ROW_W-1:0] sc_cs_old_reg;
  wire    [ LANES*NODE_W-1:0] sc_leaf;
  reg     [ LANES*NODE_W-1:0] sc_scan;
  reg     [        LANES-1:0] sc_scan_head;
  reg     [   CPW*NODE_W-1:0] sc_desc_node;
  wire    [CPW*CS_DESC_W-1:0] sc_desc_state;
  wire    [          CPW-1:0] sc_desc_sign;
  wire    [  LANES*MSG_W-1:0] sc_lane_r;
  wire    [        LANES-1:0] sc_lane_sign;

  // write-back stage
  reg     [CPW*CS_DESC_W-1:0] wb_desc_state_reg;
  reg     [        LANES-1:0] wb_lane_sign_reg;
  reg     [  LANES*MSG_W-1:0] wb_lane_r_reg;
  reg     [     CS_ROW_W-1:0] wb_cs_old_reg;

  assign state_rd_en   = de_valid & pipe_adv_front;
  assign state_wr_en   = wb_valid & pipe_adv_back & ~wb_parity;
  assign state_wr_data = {wb_desc_state_reg, wb_lane_sign_reg};

  chv_ram_2p #(
      .DEPTH (W_MAX),
      .WIDTH (CS_ROW_W),
      .ADDR_W(ROW_W)
  ) u_state_ram (
      .clk    (clk),
      .rd_en  (state_rd_en),
      .rd_addr(de_row),
      .rd_data(state_rd_data),
      .wr_en  (state_wr_en),
      .wr_addr(wb_row),
      .wr_data(state_wr_data)
  );

  // decode to read
  always @(posedge clk) begin
    if (state_rd_en) begin
      rd_lane_valid_reg <= de_lane_valid;
      rd_lane_desc_reg  <= de_lane_desc;
      rd_lane_pos_reg   <= de_lane_pos;
      rd_desc_valid_reg <= de_desc_valid;
    end
  end

  // A row can be read again before its previous write lands (short tables, stalled RD rows). The
  // written row replaces the memory data, from a register for a write that met the read or came
  // during a stall, and directly for a write in the cycle the row leaves RD.
  assign de_fwd_now = state_wr_en & (wb_row == de_row);
  assign rd_fwd_now = state_wr_en & (wb_row == rd_row);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_fwd_hit_reg <= 1'b0;
    end else if (pipe_adv_front) begin
      rd_fwd_hit_reg <= de_fwd_now;
    end else if (rd_fwd_now) begin
      rd_fwd_hit_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (pipe_adv_front ? de_fwd_now : rd_fwd_now) begin
      rd_fwd_cs_reg <= state_wr_data;
    end
  end

  // check-state row of the RD row, an all-zero row decodes to r_old = 0 in every lane
  always @* begin
    if (rd_zero_r) begin
      rd_cs_used = {CS_ROW_W{1'b0}};
    end else if (rd_restore) begin
      rd_cs_used = rd_snap_cs;
    end else if (rd_fwd_now) begin
      rd_cs_used = state_wr_data;
    end else if (rd_fwd_hit_reg) begin
      rd_cs_used = rd_fwd_cs_reg;
    end else begin
      rd_cs_used = state_rd_data;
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

      assign rd_lane_end[lane] = rd_lane_valid_reg[lane] & rd_desc_valid_reg[lane_desc] & last;
    end
  endgenerate

  // read to scan
  always @(posedge clk) begin
    if (rd_valid & pipe_adv_front) begin
      sc_lane_head_reg <= rd_lane_head;
      sc_lane_end_reg  <= rd_lane_end;
      sc_lane_desc_reg <= rd_lane_desc_reg;
      sc_lane_pos_reg  <= rd_lane_pos_reg;
      sc_desc_synd_reg <= rd_desc_synd;
      sc_cs_old_reg    <= rd_cs_used;
    end
  end

  // scan leaves
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_leaf
      wire [MSG_W-1:0] message;
      wire [MAG_W-1:0] magnitude;

      assign message = sc_msg[lane*MSG_W+:MSG_W];
      assign magnitude = message[MSG_W-1] ? -message[MAG_W-1:0] : message[MAG_W-1:0];
      assign sc_leaf[lane*NODE_W+:NODE_W] = {
        magnitude, MAG_MAX, sc_lane_pos_reg[lane*POS_W+:POS_W], message[MSG_W-1]
      };
    end
  endgenerate

  // segmented prefix scan, lanes are updated from the top so that the lower operand is still
  // the previous level
  always @* begin
    sc_scan      = sc_leaf;
    sc_scan_head = sc_lane_head_reg;
    for (level = 0; level < SCAN_LEVELS; level = level + 1) begin
      for (i = LANES - 1; i >= (1 << level); i = i - 1) begin
        if (!sc_scan_head[i]) begin
          sc_scan[i*NODE_W+:NODE_W] =
              merge_nodes(sc_scan[(i-(1<<level))*NODE_W+:NODE_W], sc_scan[i*NODE_W+:NODE_W]);
        end
        sc_scan_head[i] = sc_scan_head[i] | sc_scan_head[i-(1<<level)];
      end
    end
  end

  // check totals from the last lane of each segment, descriptor d can only end between lane d
  // and lane 16d+15 because every valid check has a weight of 1 to 16
  always @* begin
    sc_desc_node = {(CPW * NODE_W) {1'b0}};
    for (d = 0; d < CPW; d = d + 1) begin
      for (i = d; (i < LANES) && (i < (d + 1) * `CHV_MAX_WEIGHT); i = i + 1) begin
        if (sc_lane_end_reg[i] && (sc_lane_desc_reg[i*DESC_W+:DESC_W] == d[DESC_W-1:0])) begin
          sc_desc_node[d*NODE_W+:NODE_W] = sc_desc_node[d*NODE_W+:NODE_W] | sc_scan[i*NODE_W+:NODE_W];
        end
      end
    end
  end

  generate
    for (desc = 0; desc < CPW; desc = desc + 1) begin : g_desc
      wire [NODE_W-1:0] node;

      assign node = sc_desc_node[desc*NODE_W+:NODE_W];
      assign sc_desc_sign[desc] = sc_desc_synd_reg[desc] ^ node[0];
      assign sc_desc_state[desc*CS_DESC_W+:CS_DESC_W] = {
        normalize(job_norm, node[1+CS_MIN1_LSB+:MAG_W]),
        normalize(job_norm, node[1+CS_MIN2_LSB+:MAG_W]),
        node[1+CS_POS_LSB+:POS_W]
      };
    end
  endgenerate

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_sc_lane
      wire [   DESC_W-1:0] lane_desc;
      wire [CS_DESC_W-1:0] lane_state;

      assign lane_desc = sc_lane_desc_reg[lane*DESC_W+:DESC_W];
      assign lane_state = sc_desc_state[lane_desc*CS_DESC_W+:CS_DESC_W];
      assign sc_lane_sign[lane] = sc_desc_sign[lane_desc] ^ sc_msg[lane*MSG_W+MSG_W-1];
      assign sc_lane_r[lane*MSG_W+:MSG_W] = check_message(
          sc_lane_sign[lane], sc_lane_pos_reg[lane*POS_W+:POS_W], lane_state
      );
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
