module chv_vnu_xbar #(
    parameter PORTS = 64,
    parameter WIDTH = 8
) (
    input  [PORTS*PORTS-1:0] sel,
    input  [PORTS*WIDTH-1:0] data_in,
    output [PORTS*WIDTH-1:0] data_out
);

  // selects are one-hot or zero, so each output is a flat and-or with no priority chain
  wire [WIDTH*PORTS-1:0] plane;

  genvar port;
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_plane
      for (port = 0; port < PORTS; port = port + 1) begin : g_in
        assign plane[bit_index*PORTS+port] = data_in[port*WIDTH+bit_index];
      end
    end

    for (port = 0; port < PORTS; port = port + 1) begin : g_out
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_bit
        assign data_out[port*WIDTH+bit_index] =
            |(sel[port*PORTS+:PORTS] & plane[bit_index*PORTS+:PORTS]);
      end
    end
  endgenerate

endmodule
