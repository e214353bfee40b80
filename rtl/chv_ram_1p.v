module chv_ram_1p #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter ADDR_W = 6
) (
    input               clk,
    input               en,
    input               we,
    input  [ADDR_W-1:0] addr,
    input  [ WIDTH-1:0] wdata,
    input  [ WIDTH-1:0] wmask,
    output [ WIDTH-1:0] rdata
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
      localparam TILE_WIDTH = 64;
      localparam TILE_DEPTH = (DEPTH <= 64) ? 64 :
                              (DEPTH <= 256) ? 256 :
                              (DEPTH <= 512) ? 512 :
                              (DEPTH <= 1024) ? 1024 : 2048;
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
      localparam PAD_WIDTH = COLUMNS * TILE_WIDTH;
      localparam FULL_ADDR_W = TILE_ADDR_W + BANK_W;

      // padded address and data
      wire [FULL_ADDR_W-1:0] full_addr;
      wire [  PAD_WIDTH-1:0] pad_wdata;
      wire [  PAD_WIDTH-1:0] pad_wmask;
      wire [  PAD_WIDTH-1:0] bank_rdata[0:BANKS-1];
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [     BANK_W-1:0] bank;

      if (ADDR_W >= FULL_ADDR_W) begin : g_addr_cut
        assign full_addr = addr[FULL_ADDR_W-1:0];
      end else begin : g_addr_pad
        assign full_addr[ADDR_W-1:0] = addr;
        assign full_addr[FULL_ADDR_W-1:ADDR_W] = {(FULL_ADDR_W - ADDR_W) {1'b0}};
      end

      assign tile_addr = full_addr[TILE_ADDR_W-1:0];
      assign bank = (BANKS > 1) ? full_addr[FULL_ADDR_W-1:TILE_ADDR_W] : {BANK_W{1'b0}};

      assign pad_wdata[WIDTH-1:0] = wdata;
      assign pad_wmask[WIDTH-1:0] = wmask;
      if (PAD_WIDTH > WIDTH) begin : g_pad
        assign pad_wdata[PAD_WIDTH-1:WIDTH] = {(PAD_WIDTH - WIDTH) {1'b0}};
        assign pad_wmask[PAD_WIDTH-1:WIDTH] = {(PAD_WIDTH - WIDTH) {1'b0}};
      end

      // read bank select
      if (BANKS > 1) begin : g_read_bank
        reg [BANK_W-1:0] read_bank;

        always @(posedge clk) begin
          if (en && !we) begin
            read_bank <= bank;
          end
        end

        assign rdata = bank_rdata[read_bank][WIDTH-1:0];
      end else begin : g_single_bank
        assign rdata = bank_rdata[0][WIDTH-1:0];
      end

      // macro array
      genvar b, c;
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire tile_men;
        wire tile_wen;
        wire tile_ren;

        assign tile_men = en && (bank == b);
        assign tile_wen = we;
        assign tile_ren = !we;

        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          wire [TILE_WIDTH-1:0] tile_din;
          wire [TILE_WIDTH-1:0] tile_bm;
          wire [TILE_WIDTH-1:0] tile_dout;

          assign tile_din = pad_wdata[c*TILE_WIDTH+:TILE_WIDTH];
          assign tile_bm = pad_wmask[c*TILE_WIDTH+:TILE_WIDTH];
          assign bank_rdata[b][c*TILE_WIDTH+:TILE_WIDTH] = tile_dout;

          if (TILE_DEPTH == 64) begin : g_64x64
            RM_IHPSG13_1P_64x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (tile_addr),
                .A_DIN      (tile_din),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_dout),
                .A_BM       (tile_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .A_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .A_BIST_BM  ({TILE_WIDTH{1'b0}})
            );
          end else if (TILE_DEPTH == 256) begin : g_256x64
            RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (tile_addr),
                .A_DIN      (tile_din),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_dout),
                .A_BM       (tile_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .A_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .A_BIST_BM  ({TILE_WIDTH{1'b0}})
            );
          end else if (TILE_DEPTH == 512) begin : g_512x64
            RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (tile_addr),
                .A_DIN      (tile_din),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_dout),
                .A_BM       (tile_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .A_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .A_BIST_BM  ({TILE_WIDTH{1'b0}})
            );
          end else if (TILE_DEPTH == 1024) begin : g_1024x64
            RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (tile_addr),
                .A_DIN      (tile_din),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_dout),
                .A_BM       (tile_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .A_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .A_BIST_BM  ({TILE_WIDTH{1'b0}})
            );
          end else begin : g_2048x64
            RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
                .A_CLK      (clk),
                .A_MEN      (tile_men),
                .A_WEN      (tile_wen),
                .A_REN      (tile_ren),
                .A_ADDR     (tile_addr),
                .A_DIN      (tile_din),
                .A_DLY      (1'b1),
                .A_DOUT     (tile_dout),
                .A_BM       (tile_bm),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({TILE_ADDR_W{1'b0}}),
                .A_BIST_DIN ({TILE_WIDTH{1'b0}}),
                .A_BIST_BM  ({TILE_WIDTH{1'b0}})
            );
          end
        end
      end

    end else begin : g_model

      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
        end
        if (en && !we) begin
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
