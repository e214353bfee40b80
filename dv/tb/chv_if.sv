`timescale 1ns / 1ps
`default_nettype none

interface chv_ctl_if (input wire logic clk);
  logic rst_n;
  logic irq;
  int unsigned cycle;
  int unsigned stalls;
endinterface

interface chv_axil_if (input wire logic clk);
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

interface chv_axi_if (input wire logic clk);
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

interface chv_synd_if (input wire logic clk);
  logic [63:0] tdata;
  logic [23:0] tuser;
  logic tlast;
  logic tvalid;
  logic tready;
endinterface

interface chv_result_if (input wire logic clk);
  logic [63:0] tdata;
  logic [7:0] tuser;
  logic tlast;
  logic tvalid;
  logic tready;
endinterface

`default_nettype wire
