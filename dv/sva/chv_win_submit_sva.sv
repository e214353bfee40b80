`default_nettype none
`include "chv_win_defs.vh"

module chv_win_submit_sva (
    input wire clk,
    input wire rst_n,

    input wire                      sub_req,
    input wire                      sub_abort,
    input wire [`CHV_WIN_TAG_W-1:0] sub_tag,
    input wire [              31:0] cfg_dec_base,
    input wire                      sub_ready,
    input wire                      sub_done,
    input wire                      sub_okay,

    input wire [31:0] m_axil_awaddr,
    input wire        m_axil_awvalid,
    input wire        m_axil_awready,
    input wire [31:0] m_axil_wdata,
    input wire [ 3:0] m_axil_wstrb,
    input wire        m_axil_wvalid,
    input wire        m_axil_wready,
    input wire [ 1:0] m_axil_bresp,
    input wire        m_axil_bvalid,
    input wire        m_axil_bready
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

  wire aw_take = m_axil_awvalid && m_axil_awready;
  wire w_take = m_axil_wvalid && m_axil_wready;
  wire b_take = m_axil_bvalid && m_axil_bready;

  // expected write, from the request
  logic [31:0] want_addr;
  logic [31:0] want_data;
  logic        aw_owed;
  logic        w_owed;
  logic        b_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_owed <= 1'b0;
      w_owed  <= 1'b0;
      b_owed  <= 1'b0;
    end else if (sub_req && sub_ready) begin
      want_addr <= cfg_dec_base + (sub_abort ? `CHV_WIN_DEC_ABORT : `CHV_WIN_DEC_SUBMIT);
      want_data <= 32'(sub_tag);
      aw_owed <= 1'b1;
      w_owed <= 1'b1;
      b_owed <= 1'b1;
    end else begin
      if (aw_take) begin
        aw_owed <= 1'b0;
      end
      if (w_take) begin
        w_owed <= 1'b0;
      end
      if (b_take) begin
        b_owed <= 1'b0;
      end
    end
  end

  // quiet in reset and the cycle after
  quiet_after_reset :
  assert property (@(posedge clk) reset_edge |-> !m_axil_awvalid && !m_axil_wvalid &&
      !m_axil_bready);

  // AXI4-Lite master rules
  aw_held :
  assert property (settled && m_axil_awvalid && !m_axil_awready |=> m_axil_awvalid && $stable(
      m_axil_awaddr
  ));

  w_held :
  assert property (settled && m_axil_wvalid && !m_axil_wready |=> m_axil_wvalid && $stable(
      m_axil_wdata
  ) && $stable(
      m_axil_wstrb
  ));

  full_strobe :
  assert property (m_axil_wvalid |-> m_axil_wstrb == 4'hF);

  address_and_data_together :
  assert property (settled |-> $rose(m_axil_awvalid) == $rose(m_axil_wvalid));

  valid_only_when_owed :
  assert property ((m_axil_awvalid |-> aw_owed) and (m_axil_wvalid |-> w_owed));

  one_write_at_a_time :
  assert property (sub_req |-> sub_ready && !b_owed);

  response_after_both :
  assert property (m_axil_bready |-> b_owed && !aw_owed && !w_owed);

  write_fields :
  assert property (m_axil_awvalid |-> m_axil_awaddr == want_addr && m_axil_wdata == want_data);

  // outcome one cycle after the response
  done_after_response :
  assert property (settled |-> sub_done == $past(b_take));

  okay_outcome :
  assert property (sub_done |-> sub_okay == ($past(m_axil_bresp) == 2'b00));

  okay_with_done :
  assert property (sub_okay |-> sub_done);

  ready_when_free :
  assert property (sub_ready == !b_owed);

  covers_abort :
  cover property (sub_req && sub_abort);

  covers_error :
  cover property (sub_done && !sub_okay);

  covers_split :
  cover property (aw_take && !w_take);

endmodule

`default_nettype wire
