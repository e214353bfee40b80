`default_nettype none

module chv_axil_slave_sva #(
    parameter GRANT_STAGE = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,
    input wire        ar_have,
    input wire        aw_have,
    input wire        w_have,
    input wire        rd_en,
    input wire [31:0] rd_data,
    input wire        rd_error,
    input wire        wr_en,
    input wire        wr_error
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // look-back checks start two edges after reset, the checker has no reset
  logic reset_released = 1'b0;
  logic reset_settled = 1'b0;
  logic reset_edge = 1'b0;

  always @(posedge clk) begin
    reset_released <= rst_n;
    reset_settled <= reset_released && rst_n;
    reset_edge <= !rst_n;
  end

  wire response_busy = s_axil_rvalid || s_axil_bvalid;

  // quiet in reset and the cycle after it
  quiet_after_reset :
  assert property (@(posedge clk) reset_edge |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !rd_en && !wr_en);

  // address and data, one of each
  one_address_each :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_axil_arready && ar_have) && !(s_axil_awready && aw_have) && !(s_axil_wready && w_have));

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_arvalid && s_axil_arready |=> ar_have);

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_awvalid && s_axil_awready |=> aw_have);

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_wvalid && s_axil_wready |=> w_have);

  ar_kept_until_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      ar_have && !rd_en |=> ar_have);

  aw_kept_until_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      aw_have && !wr_en |=> aw_have);

  w_kept_until_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      w_have && !wr_en |=> w_have);

  // one transaction at a time
  read_with_address :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> ar_have && !response_busy);

  write_with_address_and_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> aw_have && w_have && !response_busy);

  read_or_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_en && wr_en));

  one_response_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_rvalid && s_axil_bvalid));

  // the waiting read goes first
  generate
    if (GRANT_STAGE != 0) begin : g_grant_reg
      read_granted :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
          ar_have && !response_busy && !rd_en && !wr_en |=> rd_en);

      write_granted :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
          aw_have && w_have && !ar_have && !response_busy && !rd_en && !wr_en |=> wr_en);

      grant_from_idle :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
          rd_en || wr_en |-> !$past(
          response_busy
      ) && !$past(
          rd_en || wr_en
      ));
    end else begin : g_grant_direct
      read_granted :
      assert property (@(posedge clk) disable iff (!rst_n) ar_have && !response_busy |-> rd_en);

      write_granted :
      assert property (@(posedge clk) disable iff (!rst_n)
          aw_have && w_have && !ar_have && !response_busy |-> wr_en);

      read_before_write :
      assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !ar_have);
    end
  endgenerate

  // responses
  rvalid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      rd_en |=> s_axil_rvalid && !ar_have && s_axil_rresp == ($past(
      rd_error
  ) ? RESP_SLVERR : RESP_OKAY) && s_axil_rdata == ($past(
      rd_error
  ) ? 32'd0 : $past(
      rd_data
  )));

  bvalid_after_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      wr_en |=> s_axil_bvalid && !aw_have && !w_have && s_axil_bresp == ($past(
      wr_error
  ) ? RESP_SLVERR : RESP_OKAY));

  rvalid_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  bvalid_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  rvalid_drops_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_rvalid && s_axil_rready |=> !s_axil_rvalid);

  bvalid_drops_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_bvalid && s_axil_bready |=> !s_axil_bvalid);

  no_read_response_without_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !s_axil_rvalid && !rd_en |=> !s_axil_rvalid);

  no_write_response_without_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !s_axil_bvalid && !wr_en |=> !s_axil_bvalid);

endmodule

`default_nettype wire
