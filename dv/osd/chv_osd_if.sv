`default_nettype none
`timescale 1ns / 1ps

interface osd_ctl_if (input wire clk);
  logic rst_n;
  logic irq;
  int cycle;
  int resets;
endinterface

interface osd_axil_if (input wire clk);
  logic [11:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [11:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
endinterface

interface osd_axi_if (input wire clk);
  logic [3:0] awid;
  logic [19:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [3:0] arid;
  logic [19:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [3:0] rid;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
endinterface

interface osd_stream_if (input wire clk);
  logic [63:0] tdata;
  logic [7:0] tuser;
  logic tlast;
  logic tvalid;
  logic tready;
endinterface

`default_nettype wire
