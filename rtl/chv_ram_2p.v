module chv_ram_2p #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input               clk,
    input               rd_en,
    input  [ADDR_W-1:0] rd_addr,
    output [ WIDTH-1:0] rd_data,
    input               wr_en,
    input  [ADDR_W-1:0] wr_addr,
    input  [ WIDTH-1:0] wr_data
);

`ifdef CHV_SRAM_MACROS
  localparam MACRO_MIN_BITS = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH > MACRO_MIN_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro

      // tile shape
      localparam TILE_WIDTH = 32;
      localparam TILE_DEPTH = (DEPTH <= 256) ? 256 : (DEPTH <= 512) ? 512 : 1024;
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
      localparam PAD_WIDTH = COLUMNS * TILE_WIDTH;
      localparam FULL_ADDR_W = TILE_ADDR_W + BANK_W;

      // padded addresses and data
      wire [FULL_ADDR_W-1:0] full_rd_addr;
      wire [FULL_ADDR_W-1:0] full_wr_addr;
      wire [  PAD_WIDTH-1:0] pad_wr_data;
      wire [  PAD_WIDTH-1:0] pad_wr_mask;
      wire [  PAD_WIDTH-1:0] bank_rd_data [0:BANKS-1];
      wire [     BANK_W-1:0] rd_bank;
      wire [     BANK_W-1:0] wr_bank;

      if (ADDR_W >= FULL_ADDR_W) begin : g_addr_cut
        assign full_rd_addr = rd_addr[FULL_ADDR_W-1:0];
        assign full_wr_addr = wr_addr[FULL_ADDR_W-1:0];
      end else begin : g_addr_pad
        assign full_rd_addr[ADDR_W-1:0] = rd_addr;
        assign full_wr_addr[ADDR_W-1:0] = wr_addr;
        assign full_rd_addr[FULL_ADDR_W-1:ADDR_W] = {(FULL_ADDR_W - ADDR_W) {1'b0}};
        assign full_wr_addr[FULL_ADDR_W-1:ADDR_W] = {(FULL_ADDR_W - ADDR_W) {1'b0}};
      end

      assign rd_bank = (BANKS > 1) ? full_rd_addr[FULL_ADDR_W-1:TILE_ADDR_W] : {BANK_W{1'b0}};
      assign wr_bank = (BANKS > 1) ? full_wr_addr[FULL_ADDR_W-1:TILE_ADDR_W] : {BANK_W{1'b0}};

      assign pad_wr_data[WIDTH-1:0] = wr_data;
      assign pad_wr_mask[WIDTH-1:0] = {WIDTH{1'b1}};
      if (PAD_WIDTH > WIDTH) begin : g_pad
        assign pad_wr_data[PAD_WIDTH-1:WIDTH] = {(PAD_WIDTH - WIDTH) {1'b0}};
        assign pad_wr_mask[PAD_WIDTH-1:WIDTH] = {(PAD_WIDTH - WIDTH) {1'b0}};
      end

      // read bank select
      if (BANKS > 1) begin : g_read_bank
        reg [BANK_W-1:0] read_bank;

        always @(posedge clk) begin
          if (rd_en) begin
            read_bank <= rd_bank;
          end
        end

        assign rd_data = bank_rd_data[read_bank][WIDTH-1:0];
      end else begin : g_single_bank
        assign rd_data = bank_rd_data[0][WIDTH-1:0];
      end

      // macro array, port A writes and port B reads
      genvar b, c;
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire write_men;
        wire read_men;

        assign write_men = wr_en && (wr_bank == b);
        assign read_men  = rd_en && (rd_bank == b);

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          wire [TILE_WIDTH-1:0] tile_din;
          wire [TILE_WIDTH-1:0] tile_bm;
          wire [TILE_WIDTH-1:0] tile_dout;
          wire [TILE_WIDTH-1:0] unused_dout;

          assign tile_din = pad_wr_data[c*TILE_WIDTH+:TILE_WIDTH];
          assign tile_bm = pad_wr_mask[c*TILE_WIDTH+:TILE_WIDTH];
          assign bank_rd_data[b][c*TILE_WIDTH+:TILE_WIDTH] = tile_dout;

          if (TILE_DEPTH == 256) begin : g_256x32
            RM_IHPSG13_2P_256x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (write_men),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (full_wr_addr[TILE_ADDR_W-1:0]),
                .A_DIN      (tile_din),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_dout),
                .A_BM       (tile_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .A_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .A_BIST_BM  ({TILE_WIDTH{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (read_men),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (full_rd_addr[TILE_ADDR_W-1:0]),
                .B_DIN      ({TILE_WIDTH{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_dout),
                .B_BM       ({TILE_WIDTH{1'b0}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .B_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .B_BIST_BM  ({TILE_WIDTH{1'b0}})
            );
          end else if (TILE_DEPTH == 512) begin : g_512x32
            RM_IHPSG13_2P_512x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (write_men),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (full_wr_addr[TILE_ADDR_W-1:0]),
                .A_DIN      (tile_din),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_dout),
                .A_BM       (tile_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .A_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .A_BIST_BM  ({TILE_WIDTH{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (read_men),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (full_rd_addr[TILE_ADDR_W-1:0]),
                .B_DIN      ({TILE_WIDTH{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_dout),
                .B_BM       ({TILE_WIDTH{1'b0}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .B_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .B_BIST_BM  ({TILE_WIDTH{1'b0}})
            );
          end else begin : g_1024x32
            RM_IHPSG13_2P_1024x32_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (write_men),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (full_wr_addr[TILE_ADDR_W-1:0]),
                .A_DIN      (tile_din),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_dout),
                .A_BM       (tile_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .A_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .A_BIST_BM  ({TILE_WIDTH{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (read_men),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (full_rd_addr[TILE_ADDR_W-1:0]),
                .B_DIN      ({TILE_WIDTH{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (tile_dout),
                .B_BM       ({TILE_WIDTH{1'b0}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .B_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .B_BIST_BM  ({TILE_WIDTH{1'b0}})
            );
          end
        end
      end

    end else begin : g_model

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      // a read that meets a write of its own address returns x, so that a missing forward shows up
      always @(posedge clk) begin
        if (rd_en) begin
          if (wr_en && (wr_addr == rd_addr)) begin
            rd_data_q <= {WIDTH{1'bx}};
          end else begin
            rd_data_q <= mem[rd_addr];
          end
        end
      end

      assign rd_data = rd_data_q;

    end
  endgenerate

endmodule
