module chv_axil_slave #(
    parameter ADDR_W      = 12,
    parameter WDATA_W     = 32,
    parameter GRANT_STAGE = 0
) (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire [ADDR_W-1:0] s_axil_awaddr,
    input  wire              s_axil_awvalid,
    output wire              s_axil_awready,
    input  wire [      31:0] s_axil_wdata,
    input  wire [       3:0] s_axil_wstrb,
    input  wire              s_axil_wvalid,
    output wire              s_axil_wready,
    output wire [       1:0] s_axil_bresp,
    output wire              s_axil_bvalid,
    input  wire              s_axil_bready,
    input  wire [ADDR_W-1:0] s_axil_araddr,
    input  wire              s_axil_arvalid,
    output wire              s_axil_arready,
    output wire [      31:0] s_axil_rdata,
    output wire [       1:0] s_axil_rresp,
    output wire              s_axil_rvalid,
    input  wire              s_axil_rready,

    // register file
    output wire               rd_en,
    output wire [ ADDR_W-3:0] rd_index,
    input  wire [       31:0] rd_data,
    input  wire               rd_error,
    output wire               wr_en,
    output wire [ ADDR_W-3:0] wr_index,
    output wire [WDATA_W-1:0] wr_data,
    input  wire               wr_error
);

  localparam INDEX_W = ADDR_W - 2;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // channel state
  reg                live_reg;
  reg                ar_have_reg;
  reg                aw_have_reg;
  reg                w_have_reg;
  reg  [INDEX_W-1:0] raddr_reg;
  reg  [INDEX_W-1:0] waddr_reg;
  reg  [WDATA_W-1:0] wdata_reg;
  reg                bvalid_reg;
  reg  [        1:0] bresp_reg;
  reg                rvalid_reg;
  reg  [       31:0] rdata_reg;
  reg  [        1:0] rresp_reg;

  // handshakes
  // Each ready comes from its own holding flag alone, so that no valid of the
  // port reaches a ready combinationally.
  wire               aw_fire;
  wire               w_fire;
  wire               ar_fire;

  assign s_axil_arready = live_reg & ~ar_have_reg;
  assign s_axil_awready = live_reg & ~aw_have_reg;
  assign s_axil_wready = live_reg & ~w_have_reg;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_rvalid = rvalid_reg;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  assign aw_fire = s_axil_awvalid & s_axil_awready;
  assign w_fire = s_axil_wvalid & s_axil_wready;
  assign ar_fire = s_axil_arvalid & s_axil_arready;

  // one transaction at a time, reads first
  wire response_busy;
  wire grant_busy;
  wire read_grant;
  wire write_grant;

  assign response_busy = bvalid_reg | rvalid_reg;
  assign read_grant = ar_have_reg & ~response_busy & ~grant_busy;
  assign write_grant = aw_have_reg & w_have_reg & ~ar_have_reg & ~response_busy & ~grant_busy;

  // with GRANT_STAGE set the grant is registered and the read or write follows a cycle later
  generate
    if (GRANT_STAGE != 0) begin : g_grant_reg
      reg read_grant_reg;
      reg write_grant_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          read_grant_reg  <= 1'b0;
          write_grant_reg <= 1'b0;
        end else begin
          read_grant_reg  <= read_grant;
          write_grant_reg <= write_grant;
        end
      end

      assign grant_busy = read_grant_reg | write_grant_reg;
      assign rd_en = read_grant_reg;
      assign wr_en = write_grant_reg;
    end else begin : g_grant_direct
      assign grant_busy = 1'b0;
      assign rd_en = read_grant;
      assign wr_en = write_grant;
    end
  endgenerate

  assign rd_index = raddr_reg;
  assign wr_index = waddr_reg;
  assign wr_data  = wdata_reg;

  // strobes, unused data bits and byte offsets
  wire unused_bits;

  generate
    if (WDATA_W < 32) begin : g_wdata_part
      assign unused_bits = ^{s_axil_wstrb, s_axil_wdata[31:WDATA_W], s_axil_awaddr[1:0],
          s_axil_araddr[1:0]};
    end else begin : g_wdata_full
      assign unused_bits = ^{s_axil_wstrb, s_axil_awaddr[1:0], s_axil_araddr[1:0]};
    end
  endgenerate

  // channels
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
      ar_have_reg <= 1'b0;
      aw_have_reg <= 1'b0;
      w_have_reg <= 1'b0;
      bvalid_reg <= 1'b0;
      bresp_reg <= RESP_OKAY;
      rvalid_reg <= 1'b0;
      rdata_reg <= 32'd0;
      rresp_reg <= RESP_OKAY;
    end else begin
      live_reg <= 1'b1;

      if (ar_fire) begin
        ar_have_reg <= 1'b1;
      end
      if (aw_fire) begin
        aw_have_reg <= 1'b1;
      end
      if (w_fire) begin
        w_have_reg <= 1'b1;
      end

      if (wr_en) begin
        aw_have_reg <= 1'b0;
        w_have_reg  <= 1'b0;
        bvalid_reg  <= 1'b1;
        bresp_reg   <= wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (bvalid_reg && s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end

      if (rd_en) begin
        ar_have_reg <= 1'b0;
        rvalid_reg  <= 1'b1;
        rdata_reg   <= rd_error ? 32'd0 : rd_data;
        rresp_reg   <= rd_error ? RESP_SLVERR : RESP_OKAY;
      end else if (rvalid_reg && s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_fire) begin
      raddr_reg <= s_axil_araddr[ADDR_W-1:2];
    end
    if (aw_fire) begin
      waddr_reg <= s_axil_awaddr[ADDR_W-1:2];
    end
    if (w_fire) begin
      wdata_reg <= s_axil_wdata[WDATA_W-1:0];
    end
  end

endmodule
