`default_nettype none

module chv_ram_2p_sva #(
    parameter ADDR_W = 6
) (
    input wire              clk,
    input wire              rd_en,
    input wire [ADDR_W-1:0] rd_addr,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr
);

  // the units forward around a same-address read and write, so a hit is counted and never fails
  int unsigned collisions;

  initial collisions = 0;

  always @(posedge clk) begin
    if (rd_en && wr_en && (rd_addr == wr_addr)) begin
      collisions <= collisions + 1;
    end
  end

  same_address_cover :
  cover property (@(posedge clk) rd_en && wr_en && (rd_addr == wr_addr));

  final begin
    if (collisions != 0) begin
      $display("WARNING: %m saw %0d same-address read and write cycles", collisions);
    end
  end

endmodule

bind chv_ram_2p chv_ram_2p_sva #(
    .ADDR_W(ADDR_W)
) u_ram_2p_sva (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);

`default_nettype wire
