module chv_synd_gather #(
    parameter SEL_W = 11
) (
    input  wire [(1<<SEL_W)-1:0] bits,
    input  wire [     SEL_W-1:0] sel,
    output wire                  bit_out
);

  localparam LEAVES = 1 << SEL_W;

  // balanced 2:1 tree, low select bit at the leaves
  genvar stage;
  genvar index;
  generate
    for (stage = 0; stage <= SEL_W; stage = stage + 1) begin : g_stage
      wire [(LEAVES>>stage)-1:0] node;
      if (stage == 0) begin : g_leaf
        assign node = bits;
      end else begin : g_mux
        for (index = 0; index < (LEAVES >> stage); index = index + 1) begin : g_node
          assign node[index] = sel[stage-1] ? g_stage[stage-1].node[2*index+1]
                                            : g_stage[stage-1].node[2*index];
        end
      end
    end
  endgenerate

  assign bit_out = g_stage[SEL_W].node[0];

endmodule
