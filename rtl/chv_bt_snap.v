`include "chv_defs.vh"

module chv_bt_snap #(
    parameter LANES    = `CHV_LANES,
    parameter SLOTS    = `CHV_SNAPSHOTS + 2,
    parameter W_MAX    = `CHV_W_MAX,
    parameter SLOT_W   = 3,
    parameter ROW_W    = 9,
    parameter CS_ROW_W = 288
) (
    input wire clk,

    // restore read in IS, registered into RD
    input  wire                         read_en,
    input  wire [           SLOT_W-1:0] read_slot,
    input  wire [            ROW_W-1:0] read_row,
    input  wire                         load,
    output wire [         CS_ROW_W-1:0] snap_cs,
    output wire [LANES*`CHV_POST_W-1:0] snap_post,

    // capture write in WB
    input wire                         write_en,
    input wire [           SLOT_W-1:0] write_slot,
    input wire [            ROW_W-1:0] write_row,
    input wire [         CS_ROW_W-1:0] write_cs,
    input wire [LANES*`CHV_POST_W-1:0] write_post
);

  localparam POST_ROW_W = LANES * `CHV_POST_W;
  localparam DATA_W = CS_ROW_W + POST_ROW_W;
  localparam DEPTH = SLOTS * W_MAX;
  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W-1:0] SLOT_ROWS = W_MAX;

  wire [ADDR_W-1:0] read_addr;
  wire [ADDR_W-1:0] write_addr;
  wire [ADDR_W-1:0] addr;
  wire [DATA_W-1:0] rdata;

  // slot s row r at s * W_MAX + r
  reg [ADDR_W-1:0] read_base;
  reg [ADDR_W-1:0] write_base;
  integer slot;

  always @* begin
    read_base  = {ADDR_W{1'b0}};
    write_base = {ADDR_W{1'b0}};
    for (slot = 1; slot < SLOTS; slot = slot + 1) begin
      if (read_slot == slot[SLOT_W-1:0]) begin
        read_base = slot_start(slot);
      end
      if (write_slot == slot[SLOT_W-1:0]) begin
        write_base = slot_start(slot);
      end
    end
  end

  assign read_addr = read_base + {{(ADDR_W - ROW_W) {1'b0}}, read_row};
  assign write_addr = write_base + {{(ADDR_W - ROW_W) {1'b0}}, write_row};

  // a restore sweep never captures and starts on a drained pipeline, so reads and writes never meet
  assign addr = write_en ? write_addr : read_addr;

  chv_ram_1p #(
      .DEPTH (DEPTH),
      .WIDTH (DATA_W),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .en   (read_en | write_en),
      .we   (write_en),
      .addr (addr),
      .wdata({write_post, write_cs}),
      .wmask({DATA_W{1'b1}}),
      .rdata(rdata)
  );

  // slot row into RD
  // The row is registered at the end of DE to keep the macro read time out of the restore
  // selection in RD. The macro output holds until the next read, and only an advance of IS reads,
  // so a row held in DE keeps its data.
  reg [DATA_W-1:0] rd_data_reg;

  always @(posedge clk) begin
    if (load) begin
      rd_data_reg <= rdata;
    end
  end

  assign snap_cs   = rd_data_reg[CS_ROW_W-1:0];
  assign snap_post = rd_data_reg[CS_ROW_W+:POST_ROW_W];


  function [ADDR_W-1:0] slot_start;
    input integer index;
    integer step;
    begin
      slot_start = {ADDR_W{1'b0}};
      for (step = 0; step < index; step = step + 1) begin
        slot_start = slot_start + SLOT_ROWS;
      end
    end
  endfunction

endmodule
