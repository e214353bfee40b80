`include "chv_defs.vh"

module chv_code #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    input wire clk,
    input wire rst_n,

    // table and prior port
    input  wire [  `CHV_AXI_ID_W-1:0] s_axi_awid,
    input  wire [`CHV_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                7:0] s_axi_awlen,
    input  wire [                2:0] s_axi_awsize,
    input  wire [                1:0] s_axi_awburst,
    input  wire                       s_axi_awvalid,
    output wire                       s_axi_awready,
    input  wire [               63:0] s_axi_wdata,
    input  wire [                7:0] s_axi_wstrb,
    input  wire                       s_axi_wlast,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,
    output wire [  `CHV_AXI_ID_W-1:0] s_axi_bid,
    output wire [                1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,
    input  wire [  `CHV_AXI_ID_W-1:0] s_axi_arid,
    input  wire [`CHV_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                7:0] s_axi_arlen,
    input  wire [                2:0] s_axi_arsize,
    input  wire [                1:0] s_axi_arburst,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    output wire [  `CHV_AXI_ID_W-1:0] s_axi_rid,
    output wire [               63:0] s_axi_rdata,
    output wire [                1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready,

    // code commit and committed dimensions
    input  wire                         commit_req,
    input  wire [                 12:0] commit_n,
    input  wire [                 11:0] commit_m,
    input  wire [                  9:0] commit_w,
    output wire                         commit_done,
    output wire [                  1:0] code_state,
    output wire [       `CHV_ERR_W-1:0] code_err,
    output wire [                  9:0] code_err_row,
    output wire [                  7:0] code_err_index,
    output wire [$clog2(N_MAX + 1)-1:0] code_n,
    output wire [$clog2(M_MAX + 1)-1:0] code_m,
    output wire [$clog2(W_MAX + 1)-1:0] code_w,
    input  wire                         jobs_active,
    input  wire [                  1:0] prior_busy,

    // row read for sweeps
    input  wire                               pipe_adv_front,
    input  wire                               is_valid,
    input  wire [          $clog2(W_MAX)-1:0] is_row,
    output wire [    LANES*$clog2(N_MAX)-1:0] de_lane_var,
    output wire [                  LANES-1:0] de_lane_valid,
    output wire [                  LANES-1:0] de_lane_first,
    output wire [                  LANES-1:0] de_lane_last,
    output wire [  LANES*$clog2(LANES/4)-1:0] de_lane_desc,
    output wire [       LANES*`CHV_POS_W-1:0] de_lane_pos,
    output wire [                LANES/4-1:0] de_desc_valid,
    output wire [(LANES/4)*$clog2(M_MAX)-1:0] de_desc_check,
    output wire [        $clog2(LANES+1)-1:0] de_slots,

    // prior read for initialization
    input  wire                           prior_rd_en,
    input  wire                           prior_rd_buf,
    input  wire [$clog2(N_MAX/LANES)-1:0] prior_rd_row,
    output wire [ LANES*`CHV_PRIOR_W-1:0] prior_rd_data
);

  `include "chv_params.vh"

  localparam SLOTS_W = $clog2(LANES + 1);

  // table memory row: slot indices, descriptors, layer end
  localparam SLOT_FIELD_W = VAR_W + 1;
  localparam DESC_FIELD_W = CHK_W + 1 + `CHV_WEIGHT_W + 1;
  localparam DESC_BASE = LANES * SLOT_FIELD_W;
  localparam TABLE_ROW_W = DESC_BASE + CPW * DESC_FIELD_W + 1;
  localparam LAYER_END_BIT = TABLE_ROW_W - 1;

  // flag memory row: first and last per slot, descriptor starts, slot count
  localparam START_W = (CPW - 1) * BANK_W;
  localparam FLAG_FIRST = 0;
  localparam FLAG_LAST = LANES;
  localparam FLAG_START = 2 * LANES;
  localparam FLAG_SLOTS = FLAG_START + START_W;
  localparam FLAG_ROW_W = FLAG_SLOTS + SLOTS_W;

  // s_axi beats, 8 bytes each
  localparam BEAT_ADDR_W = `CHV_AXI_ADDR_W - 3;
  localparam TABLE_BEAT_W = $clog2(LANES / 2);
  localparam TABLE_ROW_ADDR_W = BEAT_ADDR_W - TABLE_BEAT_W;
  localparam SLOT_BEATS = LANES / 4;
  localparam DESC_BEATS = CPW / 2;
  localparam LAYER_BEAT = SLOT_BEATS + DESC_BEATS;
  localparam PRIOR_BEAT_W = $clog2(LANES / 8);
  localparam PRIOR_OFFSET_W = 13;
  localparam PRIOR_BEATS = N_MAX / 8;

  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_8 = 3'd3;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  integer j;
  integer d;
  integer k;

  // ready outputs stay low in the first cycle after reset
  reg live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= 1'b1;
    end
  end

  // write burst
  reg                      aw_busy_reg;
  reg  [`CHV_AXI_ID_W-1:0] bid_reg;
  reg                      burst_bad_reg;
  reg                      burst_ok_reg;
  reg  [    BEAT_ADDR_W:0] beat_addr_reg;
  reg                      bvalid_reg;
  reg  [              1:0] bresp_reg;

  wire                     aw_fire;
  wire                     w_fire;
  wire                     b_fire;

  assign s_axi_awready = live_reg && !aw_busy_reg;
  assign s_axi_wready = aw_busy_reg && !bvalid_reg;
  assign s_axi_bvalid = bvalid_reg;
  assign s_axi_bresp = bresp_reg;
  assign s_axi_bid = bid_reg;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire = s_axi_wvalid && s_axi_wready;
  assign b_fire = bvalid_reg && s_axi_bready;

  // beat address decode
  wire                        beat_wrapped;
  wire [TABLE_ROW_ADDR_W-1:0] table_row_addr;
  wire [    TABLE_BEAT_W-1:0] table_beat;
  wire                        table_hit;
  wire                        prior_hit;
  wire                        prior_buf;
  wire [  PRIOR_OFFSET_W-1:0] prior_offset;
  wire [    PRIOR_BEAT_W-1:0] prior_beat;
  wire [          BROW_W-1:0] prior_row;

  assign beat_wrapped = beat_addr_reg[BEAT_ADDR_W];
  assign table_row_addr = beat_addr_reg[BEAT_ADDR_W-1:TABLE_BEAT_W];
  assign table_beat = beat_addr_reg[TABLE_BEAT_W-1:0];
  assign table_hit = !beat_wrapped && (table_row_addr < W_MAX) && ({{(32 - TABLE_BEAT_W) {1'b0}}, table_beat} <= LAYER_BEAT);
  assign prior_offset = beat_addr_reg[PRIOR_OFFSET_W-1:0];
  assign prior_buf = beat_addr_reg[PRIOR_OFFSET_W];
  assign prior_hit = !beat_wrapped && (beat_addr_reg[BEAT_ADDR_W-1:PRIOR_OFFSET_W+1] == 3'b100) &&
      (prior_offset < PRIOR_BEATS);
  assign prior_beat = prior_offset[PRIOR_BEAT_W-1:0];
  assign prior_row = prior_offset[PRIOR_BEAT_W+:BROW_W];

  // per-beat decision
  reg  [1:0] code_state_reg;
  wire       checking;
  wire       table_wr;
  wire [1:0] prior_wr;
  wire       beat_written;

  assign checking = (code_state_reg == `CHV_CODE_CHECKING);
  assign table_wr = w_fire && table_hit && !burst_bad_reg && !jobs_active && !checking;
  assign prior_wr[0] = w_fire && prior_hit && !prior_buf && !burst_bad_reg && !prior_busy[0];
  assign prior_wr[1] = w_fire && prior_hit && prior_buf && !burst_bad_reg && !prior_busy[1];
  assign beat_written = table_wr || (|prior_wr);

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_busy_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      bresp_reg <= RESP_OKAY;
      bid_reg <= {`CHV_AXI_ID_W{1'b0}};
      burst_bad_reg <= 1'b0;
      burst_ok_reg <= 1'b0;
      beat_addr_reg <= {(BEAT_ADDR_W + 1) {1'b0}};
    end else begin
      if (aw_fire) begin
        aw_busy_reg <= 1'b1;
        bid_reg <= s_axi_awid;
        burst_bad_reg <= (s_axi_awburst != BURST_INCR) || (s_axi_awsize != SIZE_8);
        burst_ok_reg <= 1'b1;
        beat_addr_reg <= {1'b0, s_axi_awaddr[`CHV_AXI_ADDR_W-1:3]};
      end

      if (w_fire) begin
        beat_addr_reg <= beat_addr_reg + 1'b1;
        burst_ok_reg  <= burst_ok_reg && beat_written;
        if (s_axi_wlast) begin
          bvalid_reg <= 1'b1;
          bresp_reg  <= (burst_ok_reg && beat_written) ? RESP_OKAY : RESP_SLVERR;
        end
      end

      if (b_fire) begin
        bvalid_reg  <= 1'b0;
        aw_busy_reg <= 1'b0;
      end
    end
  end

  // read bursts get zero data and SLVERR
  reg                     rvalid_reg;
  reg [`CHV_AXI_ID_W-1:0] rid_reg;
  reg [              7:0] rcount_reg;

  assign s_axi_arready = live_reg && !rvalid_reg;
  assign s_axi_rvalid = rvalid_reg;
  assign s_axi_rid = rid_reg;
  assign s_axi_rdata = 64'd0;
  assign s_axi_rresp = RESP_SLVERR;
  assign s_axi_rlast = (rcount_reg == 8'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rid_reg <= {`CHV_AXI_ID_W{1'b0}};
      rcount_reg <= 8'd0;
    end else if (s_axi_arvalid && s_axi_arready) begin
      rvalid_reg <= 1'b1;
      rid_reg <= s_axi_arid;
      rcount_reg <= s_axi_arlen;
    end else if (rvalid_reg && s_axi_rready) begin
      rcount_reg <= rcount_reg - 1'b1;
      if (rcount_reg == 8'd0) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  // table write data, one beat spread over its fields
  reg [TABLE_ROW_W-1:0] table_wdata;
  reg [TABLE_ROW_W-1:0] table_wmask;
  reg [           15:0] slot_word;
  reg [           31:0] desc_word;
  reg [            3:0] desc_strobe;
  reg                   beat_hit;

  // the range flag of an index lives in its upper byte, which holds for VAR_W and CHK_W of 8 or more
  always @* begin
    table_wdata = {TABLE_ROW_W{1'b0}};
    table_wmask = {TABLE_ROW_W{1'b0}};

    for (j = 0; j < LANES; j = j + 1) begin
      slot_word = s_axi_wdata[(j%4)*16+:16];
      beat_hit = ({{(32 - TABLE_BEAT_W) {1'b0}}, table_beat} == j / 4);
      table_wdata[j*SLOT_FIELD_W+:VAR_W] = slot_word[VAR_W-1:0];
      table_wdata[j*SLOT_FIELD_W+VAR_W] = |(slot_word >> VAR_W);
      for (k = 0; k < VAR_W; k = k + 1) begin
        table_wmask[j*SLOT_FIELD_W+k] = beat_hit && s_axi_wstrb[(j%4)*2+k/8];
      end
      table_wmask[j*SLOT_FIELD_W+VAR_W] = beat_hit && s_axi_wstrb[(j%4)*2+1];
    end

    for (d = 0; d < CPW; d = d + 1) begin
      desc_word = s_axi_wdata[(d%2)*32+:32];
      desc_strobe = s_axi_wstrb[(d%2)*4+:4];
      beat_hit = ({{(32 - TABLE_BEAT_W) {1'b0}}, table_beat} == SLOT_BEATS + d / 2);
      table_wdata[DESC_BASE+d*DESC_FIELD_W+:CHK_W] = desc_word[CHK_W-1:0];
      table_wdata[DESC_BASE+d*DESC_FIELD_W+CHK_W] = |desc_word[15:CHK_W];
      table_wdata[DESC_BASE+d*DESC_FIELD_W+CHK_W+1+:`CHV_WEIGHT_W] = desc_word[16+:`CHV_WEIGHT_W];
      table_wdata[DESC_BASE+d*DESC_FIELD_W+DESC_FIELD_W-1] = desc_word[31];
      for (k = 0; k < CHK_W; k = k + 1) begin
        table_wmask[DESC_BASE+d*DESC_FIELD_W+k] = beat_hit && desc_strobe[k/8];
      end
      table_wmask[DESC_BASE+d*DESC_FIELD_W+CHK_W] = beat_hit && desc_strobe[1];
      table_wmask[DESC_BASE+d*DESC_FIELD_W+CHK_W+1+:`CHV_WEIGHT_W] =
          {`CHV_WEIGHT_W{beat_hit && desc_strobe[2]}};
      table_wmask[DESC_BASE+d*DESC_FIELD_W+DESC_FIELD_W-1] = beat_hit && desc_strobe[3];
    end

    table_wdata[LAYER_END_BIT] = s_axi_wdata[0];
    table_wmask[LAYER_END_BIT] = ({{(32 - TABLE_BEAT_W) {1'b0}}, table_beat} == LAYER_BEAT) && s_axi_wstrb[0];
  end

  // prior write data, eight priors a beat
  reg [LANES*`CHV_PRIOR_W-1:0] prior_wdata;
  reg [LANES*`CHV_PRIOR_W-1:0] prior_wmask;

  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      prior_wdata[j*`CHV_PRIOR_W+:`CHV_PRIOR_W] = s_axi_wdata[(j%8)*8+:`CHV_PRIOR_W];
      prior_wmask[j*`CHV_PRIOR_W+:`CHV_PRIOR_W] =
          {`CHV_PRIOR_W{({{(32 - PRIOR_BEAT_W) {1'b0}}, prior_beat} == j / 8) && s_axi_wstrb[j%8]}};
    end
  end

  // check pass
  wire                         check_busy;
  wire                         check_finish;
  wire                         check_failed;
  wire [       `CHV_ERR_W-1:0] check_err;
  wire [                  9:0] check_row;
  wire [                  7:0] check_index;
  wire                         check_rd_en;
  wire [            ROW_W-1:0] check_rd_addr;
  wire                         flag_wr_en;
  wire                         flag_wr_forward;
  wire [            ROW_W-1:0] flag_wr_addr;
  wire [            LANES-1:0] flag_wr_occur;
  wire [          START_W-1:0] flag_wr_start;
  wire [          SLOTS_W-1:0] flag_wr_slots;
  wire                         commit_start;

  // decoded table row, shared by the check pass and the sweep
  wire [      TABLE_ROW_W-1:0] table_rdata;
  wire [      LANES*VAR_W-1:0] row_var;
  wire [            LANES-1:0] row_var_oor;
  wire [        CPW*CHK_W-1:0] row_check;
  wire [              CPW-1:0] row_check_oor;
  wire [CPW*`CHV_WEIGHT_W-1:0] row_weight;
  wire [              CPW-1:0] row_desc_valid;
  wire                         row_layer_end;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_slot_field
      assign row_var[g*VAR_W+:VAR_W] = table_rdata[g*SLOT_FIELD_W+:VAR_W];
      assign row_var_oor[g] = table_rdata[g*SLOT_FIELD_W+VAR_W];
    end
    for (g = 0; g < CPW; g = g + 1) begin : g_desc_field
      assign row_check[g*CHK_W+:CHK_W] = table_rdata[DESC_BASE+g*DESC_FIELD_W+:CHK_W];
      assign row_check_oor[g] = table_rdata[DESC_BASE+g*DESC_FIELD_W+CHK_W];
      assign row_weight[g*`CHV_WEIGHT_W+:`CHV_WEIGHT_W] =
          table_rdata[DESC_BASE+g*DESC_FIELD_W+CHK_W+1+:`CHV_WEIGHT_W];
      assign row_desc_valid[g] = table_rdata[DESC_BASE+g*DESC_FIELD_W+DESC_FIELD_W-1];
    end
  endgenerate

  assign row_layer_end = table_rdata[LAYER_END_BIT];

  assign commit_start  = commit_req && !check_busy;

  chv_code_check #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_check (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (commit_start),
      .start_n        (commit_n),
      .start_m        (commit_m),
      .start_w        (commit_w),
      .busy           (check_busy),
      .finish         (check_finish),
      .finish_failed  (check_failed),
      .finish_err     (check_err),
      .finish_row     (check_row),
      .finish_index   (check_index),
      .row_rd_en      (check_rd_en),
      .row_rd_addr    (check_rd_addr),
      .row_var        (row_var),
      .row_var_oor    (row_var_oor),
      .row_check      (row_check),
      .row_check_oor  (row_check_oor),
      .row_weight     (row_weight),
      .row_desc_valid (row_desc_valid),
      .row_layer_end  (row_layer_end),
      .flag_wr_en     (flag_wr_en),
      .flag_wr_forward(flag_wr_forward),
      .flag_wr_addr   (flag_wr_addr),
      .flag_wr_occur  (flag_wr_occur),
      .flag_wr_start  (flag_wr_start),
      .flag_wr_slots  (flag_wr_slots)
  );

  // committed state
  reg                  commit_done_reg;
  reg [`CHV_ERR_W-1:0] err_reg;
  reg [           9:0] err_row_reg;
  reg [           7:0] err_index_reg;
  reg [          12:0] n_reg;
  reg [          11:0] m_reg;
  reg [           9:0] w_reg;

  // a commit in the cycle of a table write starts after the write, so it wins over the clear
  always @(posedge clk) begin
    if (!rst_n) begin
      code_state_reg <= `CHV_CODE_NONE;
      commit_done_reg <= 1'b0;
      err_reg <= `CHV_ERR_NONE;
      err_row_reg <= 10'd0;
      err_index_reg <= 8'd0;
      n_reg <= 13'd0;
      m_reg <= 12'd0;
      w_reg <= 10'd0;
    end else begin
      commit_done_reg <= check_finish;
      if (commit_start) begin
        code_state_reg <= `CHV_CODE_CHECKING;
        n_reg <= commit_n;
        m_reg <= commit_m;
        w_reg <= commit_w;
      end else if (check_finish) begin
        code_state_reg <= check_failed ? `CHV_CODE_FAILED : `CHV_CODE_COMMITTED;
        err_reg <= check_failed ? check_err : `CHV_ERR_NONE;
        err_row_reg <= check_failed ? check_row : 10'd0;
        err_index_reg <= check_failed ? check_index : 8'd0;
      end else if (table_wr) begin
        code_state_reg <= `CHV_CODE_NONE;
      end
    end
  end

  wire committed;
  wire failed;

  assign committed = (code_state_reg == `CHV_CODE_COMMITTED);
  assign failed = (code_state_reg == `CHV_CODE_FAILED);
  assign commit_done = commit_done_reg;
  assign code_state = code_state_reg;
  assign code_err = failed ? err_reg : `CHV_ERR_NONE;
  assign code_err_row = failed ? err_row_reg : 10'd0;
  assign code_err_index = failed ? err_index_reg : 8'd0;
  assign code_n = committed ? n_reg[N_W-1:0] : {N_W{1'b0}};
  assign code_m = committed ? m_reg[M_W-1:0] : {M_W{1'b0}};
  assign code_w = committed ? w_reg[W_W-1:0] : {W_W{1'b0}};

  // table memory
  wire             sweep_rd;
  wire             table_en;
  wire [ROW_W-1:0] table_addr;

  assign sweep_rd   = is_valid && pipe_adv_front;
  assign table_en   = table_wr || check_rd_en || sweep_rd;
  assign table_addr = table_wr ? table_row_addr[ROW_W-1:0] : check_busy ? check_rd_addr : is_row;

  chv_ram_1p #(
      .DEPTH (W_MAX),
      .WIDTH (TABLE_ROW_W),
      .ADDR_W(ROW_W)
  ) u_table (
      .clk  (clk),
      .en   (table_en),
      .we   (table_wr),
      .addr (table_addr),
      .wdata(table_wdata),
      .wmask(table_wmask),
      .rdata(table_rdata)
  );

  // occurrence flag memory
  wire [FLAG_ROW_W-1:0] flag_wdata;
  wire [FLAG_ROW_W-1:0] flag_wmask;
  wire [FLAG_ROW_W-1:0] flag_rdata;

  assign flag_wdata = {flag_wr_slots, flag_wr_start, flag_wr_occur, flag_wr_occur};
  assign flag_wmask = flag_wr_forward ? {{(SLOTS_W + START_W) {1'b1}}, {LANES{1'b0}}, {LANES{1'b1}}} :
      {{(SLOTS_W + START_W) {1'b0}}, {LANES{1'b1}}, {LANES{1'b0}}};

  chv_ram_1p #(
      .DEPTH (W_MAX),
      .WIDTH (FLAG_ROW_W),
      .ADDR_W(ROW_W)
  ) u_flags (
      .clk  (clk),
      .en   (flag_wr_en || sweep_rd),
      .we   (flag_wr_en),
      .addr (flag_wr_en ? flag_wr_addr : is_row),
      .wdata(flag_wdata),
      .wmask(flag_wmask),
      .rdata(flag_rdata)
  );

  // row decode
  wire [         SLOTS_W-1:0] flag_slots;
  wire [         START_W-1:0] flag_start;
  reg  [           LANES-1:0] lane_valid;
  reg  [    LANES*DESC_W-1:0] lane_desc;
  reg  [LANES*`CHV_POS_W-1:0] lane_pos;
  reg  [             CPW-1:0] desc_reached;
  reg  [             CPW-1:0] desc_here;
  reg  [          BANK_W-1:0] lane_start;
  reg  [          BANK_W-1:0] lane_offset;

  assign flag_slots = flag_rdata[FLAG_SLOTS+:SLOTS_W];
  assign flag_start = flag_rdata[FLAG_START+:START_W];

  // the starts rise strictly with the descriptor in a committed table, so the reached set is a
  // thermometer code and its top bit names the lane's descriptor
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      lane_valid[j]   = (j < flag_slots);
      desc_reached[0] = 1'b1;
      for (d = 1; d < CPW; d = d + 1) begin
        desc_reached[d] = row_desc_valid[d] && (j >= flag_start[(d-1)*BANK_W+:BANK_W]);
      end
      for (d = 0; d < CPW - 1; d = d + 1) begin
        desc_here[d] = desc_reached[d] && !desc_reached[d+1];
      end
      desc_here[CPW-1] = desc_reached[CPW-1];

      lane_desc[j*DESC_W+:DESC_W] = {DESC_W{1'b0}};
      lane_start = {BANK_W{1'b0}};
      for (d = 1; d < CPW; d = d + 1) begin
        if (desc_here[d]) begin
          lane_desc[j*DESC_W+:DESC_W] = lane_desc[j*DESC_W+:DESC_W] | d[DESC_W-1:0];
          lane_start = lane_start | flag_start[(d-1)*BANK_W+:BANK_W];
        end
      end
      lane_offset = j[BANK_W-1:0] - lane_start;
      lane_pos[j*`CHV_POS_W+:`CHV_POS_W] = lane_offset[`CHV_POS_W-1:0];
    end
  end

  assign de_lane_var = row_var;
  assign de_lane_valid = lane_valid;
  assign de_lane_first = flag_rdata[FLAG_FIRST+:LANES];
  assign de_lane_last = flag_rdata[FLAG_LAST+:LANES];
  assign de_lane_desc = lane_desc;
  assign de_lane_pos = lane_pos;
  assign de_desc_valid = row_desc_valid;
  assign de_desc_check = row_check;
  assign de_slots = flag_slots;

  // prior buffers
  reg                           prior_rd_buf_reg;
  wire [LANES*`CHV_PRIOR_W-1:0] prior_rdata      [0:1];

  always @(posedge clk) begin
    if (prior_rd_en) begin
      prior_rd_buf_reg <= prior_rd_buf;
    end
  end

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_prior
      wire rd_this;

      assign rd_this = prior_rd_en && (prior_rd_buf == g);

      chv_ram_1p #(
          .DEPTH (BROWS),
          .WIDTH (LANES * `CHV_PRIOR_W),
          .ADDR_W(BROW_W)
      ) u_prior (
          .clk  (clk),
          .en   (prior_wr[g] || rd_this),
          .we   (prior_wr[g]),
          .addr (prior_wr[g] ? prior_row : prior_rd_row),
          .wdata(prior_wdata),
          .wmask(prior_wmask),
          .rdata(prior_rdata[g])
      );
    end
  endgenerate

  assign prior_rd_data = prior_rd_buf_reg ? prior_rdata[1] : prior_rdata[0];

  wire unused_inputs;

  assign unused_inputs = ^{s_axi_awaddr[2:0], s_axi_awlen, s_axi_araddr, s_axi_arsize,
      s_axi_arburst, desc_word[30:21], lane_offset, n_reg, m_reg, w_reg};

endmodule
