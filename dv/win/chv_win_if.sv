`default_nettype none
`timescale 1ns / 1ps

interface win_ctl_if (input wire clk);
  logic rst_n;
  logic irq;
  int cycle;
  int resets;
endinterface

interface win_axil_if (input wire clk);
  logic [14:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [14:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
endinterface

interface win_dec_if (input wire clk);
  logic [31:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
endinterface

// one width for every stream, each port uses the low bits of tuser
interface win_stream_if (input wire clk);
  logic [63:0] tdata;
  logic [23:0] tuser;
  logic tlast;
  logic tvalid;
  logic tready;
endinterface

`default_nettype wire
