`timescale 1ns / 1ps
`default_nettype none

module chv_top_sva (
    input wire logic clk,
    input wire logic rst_n,
`ifndef CHV_NETLIST
    input wire logic commit_req,
`endif
    input wire logic [11:0] s_axil_awaddr,
    input wire logic s_axil_awvalid,
    input wire logic s_axil_awready,
    input wire logic [31:0] s_axil_wdata,
    input wire logic [3:0] s_axil_wstrb,
    input wire logic s_axil_wvalid,
    input wire logic s_axil_wready,
    input wire logic [1:0] s_axil_bresp,
    input wire logic s_axil_bvalid,
    input wire logic s_axil_bready,
    input wire logic [11:0] s_axil_araddr,
    input wire logic s_axil_arvalid,
    input wire logic s_axil_arready,
    input wire logic [31:0] s_axil_rdata,
    input wire logic [1:0] s_axil_rresp,
    input wire logic s_axil_rvalid,
    input wire logic s_axil_rready,
    input wire logic [3:0] s_axi_awid,
    input wire logic [19:0] s_axi_awaddr,
    input wire logic [7:0] s_axi_awlen,
    input wire logic [2:0] s_axi_awsize,
    input wire logic [1:0] s_axi_awburst,
    input wire logic s_axi_awvalid,
    input wire logic s_axi_awready,
    input wire logic [63:0] s_axi_wdata,
    input wire logic [7:0] s_axi_wstrb,
    input wire logic s_axi_wlast,
    input wire logic s_axi_wvalid,
    input wire logic s_axi_wready,
    input wire logic [3:0] s_axi_bid,
    input wire logic [1:0] s_axi_bresp,
    input wire logic s_axi_bvalid,
    input wire logic s_axi_bready,
    input wire logic [3:0] s_axi_arid,
    input wire logic [19:0] s_axi_araddr,
    input wire logic [7:0] s_axi_arlen,
    input wire logic [2:0] s_axi_arsize,
    input wire logic [1:0] s_axi_arburst,
    input wire logic s_axi_arvalid,
    input wire logic s_axi_arready,
    input wire logic [3:0] s_axi_rid,
    input wire logic [63:0] s_axi_rdata,
    input wire logic [1:0] s_axi_rresp,
    input wire logic s_axi_rlast,
    input wire logic s_axi_rvalid,
    input wire logic s_axi_rready,
    input wire logic [63:0] s_axis_tdata,
    input wire logic [23:0] s_axis_tuser,
    input wire logic s_axis_tlast,
    input wire logic s_axis_tvalid,
    input wire logic s_axis_tready,
    input wire logic [63:0] m_axis_tdata,
    input wire logic [7:0] m_axis_tuser,
    input wire logic m_axis_tlast,
    input wire logic m_axis_tvalid,
    input wire logic m_axis_tready,
    input wire logic irq
);

  int   failures = 0;

  // rst_n released by the edge that ends reset is already high when that edge's attempts start
  logic rst_seen = 1'b0;
  always @(posedge clk) rst_seen <= rst_n;

  wire lite_aw = s_axil_awvalid && s_axil_awready;
  wire lite_w = s_axil_wvalid && s_axil_wready;
  wire lite_b = s_axil_bvalid && s_axil_bready;
  wire lite_ar = s_axil_arvalid && s_axil_arready;
  wire lite_r = s_axil_rvalid && s_axil_rready;
  wire mem_aw = s_axi_awvalid && s_axi_awready;
  wire mem_w = s_axi_wvalid && s_axi_wready;
  wire mem_b = s_axi_bvalid && s_axi_bready;
  wire mem_ar = s_axi_arvalid && s_axi_arready;
  wire mem_r = s_axi_rvalid && s_axi_rready;
  wire synd_beat = s_axis_tvalid && s_axis_tready;
  wire result_beat = m_axis_tvalid && m_axis_tready;

  wire outputs_busy = s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
      s_axil_rvalid || s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid ||
      s_axi_rvalid || s_axis_tready || m_axis_tvalid || irq;

  // request and response bookkeeping
  int unsigned lite_aw_count;
  int unsigned lite_w_count;
  int unsigned lite_b_count;
  int unsigned lite_ar_count;
  int unsigned lite_r_count;
  logic mem_aw_open;
  logic mem_wlast_seen;
  logic [3:0] mem_aw_id;
  logic mem_ar_open;
  logic [3:0] mem_ar_id;
  logic [7:0] mem_ar_len;
  logic [7:0] mem_r_beat;
  int unsigned result_index;
  logic [7:0] result_tag;
  logic result_corr;

  // committed N seen on the register port, for the correction length
  logic [11:0] lite_addr;
  logic lite_addr_held;
  logic [31:0] lite_data;
  logic lite_data_held;
  logic [12:0] code_n;
  logic [12:0] committed_n;
  wire lite_perform = (lite_aw || lite_addr_held) && (lite_w || lite_data_held);
  wire [11:0] perform_addr = lite_aw ? s_axil_awaddr : lite_addr;
  wire [31:0] perform_data = lite_w ? s_axil_wdata : lite_data;
  wire [7:0] corr_beats = 8'((committed_n + 13'd63) >> 6);

  // A commit refused while a job is active or a check pass runs leaves N as it was, and the ports
  // do not show the refusal, so the unit's request marks an accepted commit. The netlist has no
  // such net, and there every commit write is taken as accepted.
`ifdef CHV_NETLIST
  wire commit_taken = lite_perform && perform_addr[11:2] == 10'h006;
`else
  wire commit_taken = commit_req;
`endif

  always @(posedge clk) begin
    if (!rst_n) begin
      lite_aw_count <= 0;
      lite_w_count <= 0;
      lite_b_count <= 0;
      lite_ar_count <= 0;
      lite_r_count <= 0;
      mem_aw_open <= 0;
      mem_wlast_seen <= 0;
      mem_aw_id <= 0;
      mem_ar_open <= 0;
      mem_ar_id <= 0;
      mem_ar_len <= 0;
      mem_r_beat <= 0;
      result_index <= 0;
      result_tag <= 0;
      result_corr <= 0;
      lite_addr_held <= 0;
      lite_data_held <= 0;
      lite_addr <= 0;
      lite_data <= 0;
      code_n <= 0;
      committed_n <= 0;
    end else begin
      lite_aw_count <= lite_aw_count + lite_aw;
      lite_w_count  <= lite_w_count + lite_w;
      lite_b_count  <= lite_b_count + lite_b;
      lite_ar_count <= lite_ar_count + lite_ar;
      lite_r_count  <= lite_r_count + lite_r;

      if (lite_perform) begin
        lite_addr_held <= 0;
        lite_data_held <= 0;
        if (perform_addr[11:2] == 10'h004) code_n <= perform_data[12:0];
      end else begin
        if (lite_aw) begin
          lite_addr <= s_axil_awaddr;
          lite_addr_held <= 1;
        end
        if (lite_w) begin
          lite_data <= s_axil_wdata;
          lite_data_held <= 1;
        end
      end

      if (commit_taken) committed_n <= code_n;

      if (mem_aw) begin
        mem_aw_open <= 1;
        mem_aw_id   <= s_axi_awid;
      end
      if (mem_w && s_axi_wlast) mem_wlast_seen <= 1;
      if (mem_b) begin
        mem_aw_open <= 0;
        mem_wlast_seen <= 0;
      end

      if (mem_ar) begin
        mem_ar_open <= 1;
        mem_ar_id   <= s_axi_arid;
        mem_ar_len  <= s_axi_arlen;
        mem_r_beat  <= 0;
      end
      if (mem_r) begin
        mem_r_beat <= mem_r_beat + 1;
        if (s_axi_rlast) mem_ar_open <= 0;
      end

      if (result_beat) begin
        result_index <= m_axis_tlast ? 0 : result_index + 1;
        if (result_index == 0) begin
          result_tag  <= m_axis_tuser;
          result_corr <= m_axis_tdata[12];
        end
      end
    end
  end

  // reset, the edge after a low sample is also the first cycle after the rise
  reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !outputs_busy)
  else begin
    failures++;
    $error("a ready, valid or irq output is high during reset or in the first cycle after it");
  end

  // control outputs known from the first reset edge on, also when the registers start unknown
  logic reset_applied = 1'b0;
  always @(posedge clk) if (!rst_n) reset_applied <= 1'b1;

  wire [12:0] controls = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    s_axi_awready,
    s_axi_wready,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rvalid,
    s_axis_tready,
    m_axis_tvalid,
    irq
  };

  controls_known :
  assert property (@(posedge clk) reset_applied |-> !$isunknown(controls))
  else begin
    failures++;
    $error("a ready, valid or irq output is unknown after reset");
  end

  // valid and payload held until the transfer
  lite_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else begin
    failures++;
    $error("s_axil AW dropped or changed before the transfer");
  end

  lite_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else begin
    failures++;
    $error("s_axil W dropped or changed before the transfer");
  end

  lite_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else begin
    failures++;
    $error("s_axil B dropped or changed before the transfer");
  end

  lite_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else begin
    failures++;
    $error("s_axil AR dropped or changed before the transfer");
  end

  lite_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else begin
    failures++;
    $error("s_axil R dropped or changed before the transfer");
  end

  mem_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid &&
      $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ))
  else begin
    failures++;
    $error("s_axi AW dropped or changed before the transfer");
  end

  mem_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ))
  else begin
    failures++;
    $error("s_axi W dropped or changed before the transfer");
  end

  mem_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else begin
    failures++;
    $error("s_axi B dropped or changed before the transfer");
  end

  mem_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid &&
      $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ))
  else begin
    failures++;
    $error("s_axi AR dropped or changed before the transfer");
  end

  mem_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else begin
    failures++;
    $error("s_axi R dropped or changed before the transfer");
  end

  synd_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ))
  else begin
    failures++;
    $error("s_axis dropped or changed before the transfer");
  end

  result_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ))
  else begin
    failures++;
    $error("m_axis dropped or changed before the transfer");
  end

  // one response per request
  lite_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axil_bvalid |-> lite_aw_count > lite_b_count && lite_w_count > lite_b_count)
  else begin
    failures++;
    $error("s_axil write response without a performed write");
  end

  lite_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axil_rvalid |-> lite_ar_count > lite_r_count)
  else begin
    failures++;
    $error("s_axil read data without a read request");
  end

  mem_one_burst :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      mem_aw_open && !mem_b |-> !s_axi_awready)
  else begin
    failures++;
    $error("s_axi AWREADY high while a write burst is open");
  end

  mem_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axi_bvalid |-> mem_aw_open && mem_wlast_seen && s_axi_bid == mem_aw_id)
  else begin
    failures++;
    $error("s_axi write response without a complete burst, or with the wrong BID");
  end

  mem_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axi_rvalid |-> mem_ar_open && s_axi_rid == mem_ar_id && s_axi_rdata == 64'd0 && s_axi_rresp == 2'b10)
  else begin
    failures++;
    $error("s_axi read beat without a request, or not zero data with SLVERR");
  end

  mem_r_last :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      s_axi_rvalid |-> s_axi_rlast == (mem_r_beat == mem_ar_len))
  else begin
    failures++;
    $error("s_axi RLAST not on beat ARLEN+1");
  end

  // result packet framing
  header_first :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      m_axis_tvalid && result_index == 0 |-> !m_axis_tlast && m_axis_tdata[7:0] == m_axis_tuser)
  else begin
    failures++;
    $error("m_axis header beat 0 with TLAST or a tag unlike TUSER");
  end

  header_second :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      m_axis_tvalid && result_index == 1 |-> m_axis_tlast == !result_corr && m_axis_tdata[63:24] == 40'd0)
  else begin
    failures++;
    $error("m_axis header beat 1 framing");
  end

  result_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      m_axis_tvalid && result_index != 0 |-> m_axis_tuser == result_tag)
  else begin
    failures++;
    $error("m_axis TUSER changed inside a packet");
  end

  correction_length :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      m_axis_tvalid && result_index >= 2 |-> m_axis_tlast == (result_index == 1 + corr_beats))
  else begin
    failures++;
    $error("m_axis correction length differs from ceil(N/64)");
  end

endmodule

bind chv_top chv_top_sva u_top_sva (.*);

`default_nettype wire
