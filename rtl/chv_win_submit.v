`include "chv_win_defs.vh"

module chv_win_submit (
    input wire clk,
    input wire rst_n,

    // requests
    input  wire                      sub_req,
    input  wire                      sub_abort,
    input  wire [`CHV_WIN_TAG_W-1:0] sub_tag,
    input  wire [              31:0] cfg_dec_base,
    output wire                      sub_ready,
    output wire                      sub_done,
    output wire                      sub_okay,

    // decoder register port
    output wire [31:0] m_axil_awaddr,
    output wire        m_axil_awvalid,
    input  wire        m_axil_awready,
    output wire [31:0] m_axil_wdata,
    output wire [ 3:0] m_axil_wstrb,
    output wire        m_axil_wvalid,
    input  wire        m_axil_wready,
    input  wire [ 1:0] m_axil_bresp,
    input  wire        m_axil_bvalid,
    output wire        m_axil_bready
);

  localparam TAG_W = `CHV_WIN_TAG_W;
  localparam [1:0] RESP_OKAY = 2'b00;

  reg         busy_reg;
  reg         awvalid_reg;
  reg         wvalid_reg;
  reg  [31:0] awaddr_reg;
  reg  [31:0] wdata_reg;
  reg         done_reg;
  reg         okay_reg;

  wire        aw_fire = m_axil_awvalid & m_axil_awready;
  wire        w_fire = m_axil_wvalid & m_axil_wready;
  wire        b_fire = m_axil_bvalid & m_axil_bready;
  wire        start = sub_req & ~busy_reg;

  // address and data offered together, each held until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b0;
      awvalid_reg <= 1'b0;
      wvalid_reg <= 1'b0;
      done_reg <= 1'b0;
      okay_reg <= 1'b0;
    end else begin
      done_reg <= b_fire;
      okay_reg <= b_fire & (m_axil_bresp == RESP_OKAY);
      if (start) begin
        busy_reg <= 1'b1;
        awvalid_reg <= 1'b1;
        wvalid_reg <= 1'b1;
      end else begin
        if (aw_fire) begin
          awvalid_reg <= 1'b0;
        end
        if (w_fire) begin
          wvalid_reg <= 1'b0;
        end
        if (b_fire) begin
          busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      awaddr_reg <= 32'd0;
      wdata_reg  <= 32'd0;
    end else if (start) begin
      awaddr_reg <= cfg_dec_base + (sub_abort ? `CHV_WIN_DEC_ABORT : `CHV_WIN_DEC_SUBMIT);
      wdata_reg  <= {{(32 - TAG_W) {1'b0}}, sub_tag};
    end
  end

  // the response is taken once both address and data are out
  assign m_axil_bready = busy_reg & ~awvalid_reg & ~wvalid_reg;

  assign m_axil_awaddr = awaddr_reg;
  assign m_axil_awvalid = awvalid_reg;
  assign m_axil_wdata = wdata_reg;
  assign m_axil_wstrb = 4'hF;
  assign m_axil_wvalid = wvalid_reg;
  assign sub_ready = ~busy_reg;
  assign sub_done = done_reg;
  assign sub_okay = okay_reg;

endmodule
