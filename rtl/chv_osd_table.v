`include "chv_osd_defs.vh"

module chv_osd_table (
    input wire clk,
    input wire rst_n,

    // table port, write address
    input  wire [  `CHV_OSD_AXI_ID_W-1:0] s_axi_awid,
    input  wire [`CHV_OSD_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                    7:0] s_axi_awlen,
    input  wire [                    2:0] s_axi_awsize,
    input  wire [                    1:0] s_axi_awburst,
    input  wire                           s_axi_awvalid,
    output wire                           s_axi_awready,

    // table port, write data and response
    input  wire [                 63:0] s_axi_wdata,
    input  wire [                  7:0] s_axi_wstrb,
    input  wire                         s_axi_wlast,
    input  wire                         s_axi_wvalid,
    output wire                         s_axi_wready,
    output wire [`CHV_OSD_AXI_ID_W-1:0] s_axi_bid,
    output wire [                  1:0] s_axi_bresp,
    output wire                         s_axi_bvalid,
    input  wire                         s_axi_bready,

    // table port, reads
    input  wire [  `CHV_OSD_AXI_ID_W-1:0] s_axi_arid,
    input  wire [`CHV_OSD_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                    7:0] s_axi_arlen,
    input  wire [                    2:0] s_axi_arsize,
    input  wire [                    1:0] s_axi_arburst,
    input  wire                           s_axi_arvalid,
    output wire                           s_axi_arready,
    output wire [  `CHV_OSD_AXI_ID_W-1:0] s_axi_rid,
    output wire [                   63:0] s_axi_rdata,
    output wire [                    1:0] s_axi_rresp,
    output wire                           s_axi_rlast,
    output wire                           s_axi_rvalid,
    input  wire                           s_axi_rready,

    // commit
    input  wire [`CHV_OSD_FIELD_W-1:0] table_n,
    input  wire [`CHV_OSD_FIELD_W-1:0] table_m,
    input  wire [`CHV_OSD_FIELD_W-1:0] table_e,
    input  wire                        commit_req,
    input  wire                        block_busy,
    output wire [    `CHV_OSD_N_W-1:0] code_n,
    output wire [    `CHV_OSD_M_W-1:0] code_m,
    output wire [                 1:0] table_state,
    output wire [  `CHV_OSD_ERR_W-1:0] table_error,
    output wire [`CHV_OSD_FIELD_W-1:0] table_err_loc,
    output wire                        table_refused,
    output wire                        commit_done,
    output wire                        commit_refused,

    // column reads
    input  wire                           sel_ptr_rd_en,
    input  wire [     `CHV_OSD_VAR_W-1:0] sel_ptr_rd_col,
    input  wire                           sel_chk_rd_en,
    input  wire [`CHV_OSD_CHK_WORD_W-1:0] sel_chk_rd_word,
    input  wire                           elim_ptr_rd_en,
    input  wire [     `CHV_OSD_VAR_W-1:0] elim_ptr_rd_col,
    input  wire                           elim_chk_rd_en,
    input  wire [`CHV_OSD_CHK_WORD_W-1:0] elim_chk_rd_word,
    input  wire                           out_ptr_rd_en,
    input  wire [     `CHV_OSD_VAR_W-1:0] out_ptr_rd_col,
    input  wire                           out_chk_rd_en,
    input  wire [`CHV_OSD_CHK_WORD_W-1:0] out_chk_rd_word,
    output wire [   `CHV_OSD_FIELD_W-1:0] ptr_rd_start,
    output wire [   `CHV_OSD_FIELD_W-1:0] ptr_rd_end,
    output wire [                   63:0] chk_rd_data
);

  localparam FIELD_W = `CHV_OSD_FIELD_W;
  localparam VAR_W = `CHV_OSD_VAR_W;
  localparam N_W = `CHV_OSD_N_W;
  localparam ERR_W = `CHV_OSD_ERR_W;
  localparam ID_W = `CHV_OSD_AXI_ID_W;
  localparam BANK_WORDS = `CHV_OSD_PTR_BANK_WORDS;
  localparam BANK_W = `CHV_OSD_PTR_BANK_W;
  localparam CHK_WORDS = `CHV_OSD_CHK_WORDS;
  localparam CHK_WORD_W = `CHV_OSD_CHK_WORD_W;
  localparam PTR_WORD_W = VAR_W - 2;
  localparam BEAT_W = `CHV_OSD_AXI_ADDR_W - 3;

  localparam [BEAT_W-1:0] PTR_TOP_BEAT = `CHV_OSD_N_MAX / 4;
  localparam [`CHV_OSD_AXI_ADDR_W-1:0] CHK_BASE = `CHV_OSD_AXI_CHK_BASE;
  localparam [BEAT_W-1:0] CHK_BASE_BEAT = CHK_BASE[`CHV_OSD_AXI_ADDR_W-1:3];
  localparam [BEAT_W-1:0] CHK_END_BEAT = CHK_BASE_BEAT + CHK_WORDS;
  localparam [PTR_WORD_W-1:0] PTR_LAST_WORD = {PTR_WORD_W{1'b1}};
  localparam [FIELD_W-1:0] N_MAX = `CHV_OSD_N_MAX;
  localparam [FIELD_W-1:0] M_MAX = `CHV_OSD_M_MAX;
  localparam [FIELD_W-1:0] E_MAX = `CHV_OSD_E_MAX;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_8 = 3'd3;

  localparam [1:0] WR_ADDR = 2'd0;
  localparam [1:0] WR_DATA = 2'd1;
  localparam [1:0] WR_RESP = 2'd2;

  localparam RD_ADDR = 1'b0;
  localparam RD_DATA = 1'b1;

  localparam [1:0] TBL_IDLE = 2'd0;
  localparam [1:0] TBL_DIMS = 2'd1;
  localparam [1:0] TBL_PASS = 2'd2;


  reg live_reg;

  // table state
  reg [1:0] tbl_reg;
  reg [1:0] state_reg;
  reg [ERR_W-1:0] error_reg;
  reg [FIELD_W-1:0] err_loc_reg;
  reg refused_reg;
  reg [FIELD_W-1:0] n_reg;
  reg [FIELD_W-1:0] m_reg;
  reg [FIELD_W-1:0] e_reg;

  wire pass_on;
  wire table_free;

  assign pass_on = (tbl_reg == TBL_PASS);
  assign table_free = ~block_busy & (tbl_reg == TBL_IDLE);

  // write bursts
  reg [1:0] wr_state_reg;
  reg [ID_W-1:0] wr_id_reg;
  reg [BEAT_W-1:0] wr_beat_reg;
  reg wr_beyond_reg;
  reg wr_burst_ok_reg;
  reg wr_error_reg;
  reg [1:0] bresp_reg;

  wire aw_fire;
  wire w_fire;
  wire beat_in_ptr;
  wire beat_in_chk;
  wire beat_write;
  wire beat_ptr_ram;
  wire beat_ptr_top;
  wire beat_chk;

  assign s_axi_awready = live_reg & (wr_state_reg == WR_ADDR);
  assign s_axi_wready = (wr_state_reg == WR_DATA);
  assign s_axi_bvalid = (wr_state_reg == WR_RESP);
  assign s_axi_bid = wr_id_reg;
  assign s_axi_bresp = bresp_reg;

  assign aw_fire = s_axi_awvalid & s_axi_awready;
  assign w_fire = s_axi_wvalid & s_axi_wready;

  // beat judging
  assign beat_in_ptr = ~wr_beyond_reg & (wr_beat_reg <= PTR_TOP_BEAT);
  assign beat_in_chk = ~wr_beyond_reg & (wr_beat_reg >= CHK_BASE_BEAT) & (wr_beat_reg < CHK_END_BEAT);
  // A beat offered while rst_n is low is not a transfer. Without the gate it would
  // still reach the memories, which keep their contents through the reset.
  assign beat_write = w_fire & rst_n & wr_burst_ok_reg & (beat_in_ptr | beat_in_chk) & table_free;
  assign beat_ptr_ram = beat_write & beat_in_ptr & (wr_beat_reg != PTR_TOP_BEAT);
  assign beat_ptr_top = beat_write & beat_in_ptr & (wr_beat_reg == PTR_TOP_BEAT);
  assign beat_chk = beat_write & beat_in_chk;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
      wr_state_reg <= WR_ADDR;
      wr_beyond_reg <= 1'b0;
      wr_burst_ok_reg <= 1'b0;
      wr_error_reg <= 1'b0;
      bresp_reg <= RESP_OKAY;
    end else begin
      live_reg <= 1'b1;
      case (wr_state_reg)
        WR_ADDR: begin
          if (aw_fire) begin
            wr_beyond_reg <= 1'b0;
            wr_burst_ok_reg <= (s_axi_awburst == BURST_INCR) & (s_axi_awsize == SIZE_8);
            wr_error_reg <= 1'b0;
            wr_state_reg <= WR_DATA;
          end
        end
        WR_DATA: begin
          if (w_fire) begin
            if (&wr_beat_reg) begin
              wr_beyond_reg <= 1'b1;
            end
            if (s_axi_wlast) begin
              bresp_reg <= (wr_error_reg | ~beat_write) ? RESP_SLVERR : RESP_OKAY;
              wr_state_reg <= WR_RESP;
            end else if (!beat_write) begin
              wr_error_reg <= 1'b1;
            end
          end
        end
        default: begin
          if (s_axi_bready) begin
            wr_state_reg <= WR_ADDR;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_id_reg   <= {ID_W{1'b0}};
      wr_beat_reg <= {BEAT_W{1'b0}};
    end else if (aw_fire) begin
      wr_id_reg   <= s_axi_awid;
      wr_beat_reg <= s_axi_awaddr[`CHV_OSD_AXI_ADDR_W-1:3];
    end else if (w_fire) begin
      wr_beat_reg <= wr_beat_reg + 1'b1;
    end
  end

  // read bursts, answered with errors
  reg rd_state_reg;
  reg [ID_W-1:0] rd_id_reg;
  reg [7:0] rd_len_reg;
  reg [7:0] rd_count_reg;

  assign s_axi_arready = live_reg & (rd_state_reg == RD_ADDR);
  assign s_axi_rvalid = (rd_state_reg == RD_DATA);
  assign s_axi_rid = rd_id_reg;
  assign s_axi_rdata = 64'd0;
  assign s_axi_rresp = RESP_SLVERR;
  assign s_axi_rlast = (rd_count_reg == rd_len_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_state_reg <= RD_ADDR;
      rd_count_reg <= 8'd0;
    end else if (rd_state_reg == RD_ADDR) begin
      if (s_axi_arvalid && s_axi_arready) begin
        rd_count_reg <= 8'd0;
        rd_state_reg <= RD_DATA;
      end
    end else if (s_axi_rready) begin
      rd_count_reg <= rd_count_reg + 1'b1;
      if (s_axi_rlast) begin
        rd_state_reg <= RD_ADDR;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_id_reg  <= {ID_W{1'b0}};
      rd_len_reg <= 8'd0;
    end else if (s_axi_arvalid && s_axi_arready) begin
      rd_id_reg  <= s_axi_arid;
      rd_len_reg <= s_axi_arlen;
    end
  end

  // byte strobes
  wire [63:0] wr_mask;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 8; byte_index = byte_index + 1) begin : g_mask
      assign wr_mask[8*byte_index+:8] = {8{s_axi_wstrb[byte_index]}};
    end
  endgenerate

  // column-read requests, at most one a cycle
  wire pass_ptr_en;
  wire [VAR_W-1:0] pass_ptr_col;
  wire pass_chk_en;
  wire [CHK_WORD_W-1:0] pass_chk_word;
  wire ptr_rd_en;
  wire [VAR_W-1:0] ptr_rd_col;
  wire chk_rd_en;
  wire [CHK_WORD_W-1:0] chk_rd_word;

  assign ptr_rd_en = sel_ptr_rd_en | elim_ptr_rd_en | out_ptr_rd_en | pass_ptr_en;
  assign ptr_rd_col = ({VAR_W{sel_ptr_rd_en}} & sel_ptr_rd_col) |
      ({VAR_W{elim_ptr_rd_en}} & elim_ptr_rd_col) | ({VAR_W{out_ptr_rd_en}} & out_ptr_rd_col) |
      ({VAR_W{pass_ptr_en}} & pass_ptr_col);
  assign chk_rd_en = sel_chk_rd_en | elim_chk_rd_en | out_chk_rd_en | pass_chk_en;
  assign chk_rd_word = ({CHK_WORD_W{sel_chk_rd_en}} & sel_chk_rd_word) |
      ({CHK_WORD_W{elim_chk_rd_en}} & elim_chk_rd_word) |
      ({CHK_WORD_W{out_chk_rd_en}} & out_chk_rd_word) |
      ({CHK_WORD_W{pass_chk_en}} & pass_chk_word);

  // pointer banks
  // Word a of the pointer region sits in bank a mod 2, so pointers j and j + 1
  // come from one read of both banks.
  wire [PTR_WORD_W-1:0] ptr_word;
  wire [1:0] ptr_field;
  wire [BANK_W-1:0] even_read_addr;
  wire [BANK_W-1:0] odd_read_addr;
  wire even_en;
  wire even_we;
  wire [BANK_W-1:0] even_addr;
  wire odd_en;
  wire odd_we;
  wire [BANK_W-1:0] odd_addr;
  wire [63:0] even_rdata;
  wire [63:0] odd_rdata;

  assign ptr_word = ptr_rd_col[VAR_W-1:2];
  assign ptr_field = ptr_rd_col[1:0];
  assign odd_read_addr = ptr_word[PTR_WORD_W-1:1];
  assign even_read_addr = ptr_word[PTR_WORD_W-1:1] + {{(BANK_W - 1) {1'b0}}, ptr_word[0]};

  assign even_we = beat_ptr_ram & ~wr_beat_reg[0];
  assign odd_we = beat_ptr_ram & wr_beat_reg[0];
  assign even_en = ptr_rd_en | even_we;
  assign odd_en = ptr_rd_en | odd_we;
  assign even_addr = even_we ? wr_beat_reg[BANK_W:1] : even_read_addr;
  assign odd_addr = odd_we ? wr_beat_reg[BANK_W:1] : odd_read_addr;

  chv_ram_1p #(
      .DEPTH (BANK_WORDS),
      .WIDTH (64),
      .ADDR_W(BANK_W)
  ) u_ptr_even (
      .clk  (clk),
      .en   (even_en),
      .we   (even_we),
      .addr (even_addr),
      .wdata(s_axi_wdata),
      .wmask(wr_mask),
      .rdata(even_rdata)
  );

  chv_ram_1p #(
      .DEPTH (BANK_WORDS),
      .WIDTH (64),
      .ADDR_W(BANK_W)
  ) u_ptr_odd (
      .clk  (clk),
      .en   (odd_en),
      .we   (odd_we),
      .addr (odd_addr),
      .wdata(s_axi_wdata),
      .wmask(wr_mask),
      .rdata(odd_rdata)
  );

  // pointer N_MAX, kept through reset like the RAMs
  reg [FIELD_W-1:0] ptr_top_reg;

  always @(posedge clk) begin
    if (beat_ptr_top) begin
      ptr_top_reg <= (ptr_top_reg & ~wr_mask[FIELD_W-1:0]) | (s_axi_wdata[FIELD_W-1:0] & wr_mask[FIELD_W-1:0]);
    end
  end

  // pointer pair select
  reg [1:0] ptr_field_reg;
  reg ptr_odd_reg;
  reg ptr_top_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_field_reg <= 2'd0;
      ptr_odd_reg <= 1'b0;
      ptr_top_word_reg <= 1'b0;
    end else if (ptr_rd_en) begin
      ptr_field_reg <= ptr_field;
      ptr_odd_reg <= ptr_word[0];
      ptr_top_word_reg <= (ptr_word == PTR_LAST_WORD);
    end
  end

  wire [63:0] ptr_word_a;
  wire [FIELD_W-1:0] ptr_next_first;
  reg [FIELD_W-1:0] ptr_end;

  assign ptr_word_a = ptr_odd_reg ? odd_rdata : even_rdata;
  assign ptr_next_first = ptr_top_word_reg ? ptr_top_reg :
      ptr_odd_reg ? even_rdata[FIELD_W-1:0] : odd_rdata[FIELD_W-1:0];
  assign ptr_rd_start = ptr_word_a[FIELD_W*ptr_field_reg+:FIELD_W];
  assign ptr_rd_end = ptr_end;

  always @* begin
    case (ptr_field_reg)
      2'd0: ptr_end = ptr_word_a[FIELD_W+:FIELD_W];
      2'd1: ptr_end = ptr_word_a[2*FIELD_W+:FIELD_W];
      2'd2: ptr_end = ptr_word_a[3*FIELD_W+:FIELD_W];
      default: ptr_end = ptr_next_first;
    endcase
  end

  // check-index memory
  wire chk_we;
  wire [CHK_WORD_W-1:0] chk_addr;

  assign chk_we   = beat_chk;
  assign chk_addr = chk_we ? wr_beat_reg[CHK_WORD_W-1:0] : chk_rd_word;

  chv_ram_1p #(
      .DEPTH (CHK_WORDS),
      .WIDTH (64),
      .ADDR_W(CHK_WORD_W)
  ) u_chk (
      .clk  (clk),
      .en   (chk_rd_en | chk_we),
      .we   (chk_we),
      .addr (chk_addr),
      .wdata(s_axi_wdata),
      .wmask(wr_mask),
      .rdata(chk_rd_data)
  );

  // commit requests
  wire commit_take;
  wire dims_fail;
  wire [ERR_W-1:0] dims_error;
  wire pass_end;
  wire pass_fail;
  wire [ERR_W-1:0] pass_error;
  wire [FIELD_W-1:0] pass_loc;

  assign commit_refused = commit_req & ~(~block_busy & (tbl_reg == TBL_IDLE));
  assign commit_take = commit_req & ~commit_refused;

  assign dims_fail = (n_reg == {FIELD_W{1'b0}}) | (n_reg > N_MAX) | (m_reg == {FIELD_W{1'b0}}) |
      (m_reg > M_MAX) | (e_reg > E_MAX);
  assign dims_error = ((n_reg == {FIELD_W{1'b0}}) | (n_reg > N_MAX)) ? `CHV_OSD_ERR_N_RANGE :
      ((m_reg == {FIELD_W{1'b0}}) | (m_reg > M_MAX)) ? `CHV_OSD_ERR_M_RANGE : `CHV_OSD_ERR_E_RANGE;

  assign commit_done = ((tbl_reg == TBL_DIMS) & dims_fail) | pass_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_reg <= TBL_IDLE;
      state_reg <= `CHV_OSD_TABLE_NONE;
      error_reg <= `CHV_OSD_ERR_NONE;
      err_loc_reg <= {FIELD_W{1'b0}};
      refused_reg <= 1'b0;
      n_reg <= {FIELD_W{1'b0}};
      m_reg <= {FIELD_W{1'b0}};
      e_reg <= {FIELD_W{1'b0}};
    end else begin
      if (beat_write) begin
        state_reg <= `CHV_OSD_TABLE_NONE;
      end

      if (commit_refused) begin
        refused_reg <= 1'b1;
      end

      case (tbl_reg)
        TBL_IDLE: begin
          if (commit_take) begin
            n_reg <= table_n;
            m_reg <= table_m;
            e_reg <= table_e;
            refused_reg <= 1'b0;
            state_reg <= `CHV_OSD_TABLE_CHECKING;
            tbl_reg <= TBL_DIMS;
          end
        end
        TBL_DIMS: begin
          if (dims_fail) begin
            state_reg <= `CHV_OSD_TABLE_FAILED;
            error_reg <= dims_error;
            err_loc_reg <= {FIELD_W{1'b0}};
            tbl_reg <= TBL_IDLE;
          end else begin
            tbl_reg <= TBL_PASS;
          end
        end
        default: begin
          if (pass_end) begin
            state_reg <= pass_fail ? `CHV_OSD_TABLE_FAILED : `CHV_OSD_TABLE_COMMITTED;
            error_reg <= pass_error;
            err_loc_reg <= pass_loc;
            tbl_reg <= TBL_IDLE;
          end
        end
      endcase
    end
  end

  assign code_n = n_reg[N_W-1:0];
  assign code_m = m_reg[`CHV_OSD_M_W-1:0];
  assign table_state = state_reg;
  assign table_error = (state_reg == `CHV_OSD_TABLE_FAILED) ? error_reg :
      (state_reg == `CHV_OSD_TABLE_COMMITTED) ? `CHV_OSD_ERR_NONE : `CHV_OSD_ERR_NOT_COMMITTED;
  assign table_err_loc = (state_reg == `CHV_OSD_TABLE_FAILED) ? err_loc_reg : {FIELD_W{1'b0}};
  assign table_refused = refused_reg;

  // check pass
  chv_osd_table_pass u_pass (
      .clk          (clk),
      .rst_n        (rst_n),
      .pass_on      (pass_on),
      .commit_n     (n_reg),
      .commit_m     (m_reg),
      .commit_e     (e_reg),
      .ptr_rd_start (ptr_rd_start),
      .ptr_rd_end   (ptr_rd_end),
      .chk_rd_data  (chk_rd_data),
      .pass_ptr_en  (pass_ptr_en),
      .pass_ptr_col (pass_ptr_col),
      .pass_chk_en  (pass_chk_en),
      .pass_chk_word(pass_chk_word),
      .pass_end     (pass_end),
      .pass_fail    (pass_fail),
      .pass_error   (pass_error),
      .pass_loc     (pass_loc)
  );

  // byte offsets, burst lengths and read bursts
  wire unused_inputs;

  assign unused_inputs = ^{s_axi_awaddr[2:0], s_axi_awlen, s_axi_araddr, s_axi_arsize,
                           s_axi_arburst};

endmodule
