module chv_osc_merge #(
    parameter WORD_W    = 33,
    parameter COMPARE_W = 33,
    parameter LEFT      = 16,
    parameter RIGHT     = 16,
    parameter KEEP      = 16
) (
    input  wire [ LEFT*WORD_W-1:0] left,
    input  wire [RIGHT*WORD_W-1:0] right,
    output reg  [ KEEP*WORD_W-1:0] merged
);

  // ranks are compared in groups of 4 bits joined by a tree, so the compare depth grows with
  // the log of the width
  localparam GROUP_W = 4;
  localparam GROUPS = (COMPARE_W + GROUP_W - 1) / GROUP_W;
  localparam TREE_W = 1 << $clog2(GROUPS);

  function ranks_above;
    input [COMPARE_W-1:0] upper;
    input [COMPARE_W-1:0] lower;
    reg [TREE_W*GROUP_W-1:0] upper_wide;
    reg [TREE_W*GROUP_W-1:0] lower_wide;
    reg [TREE_W-1:0] above;
    reg [TREE_W-1:0] equal;
    integer group;
    integer width;
    begin
      upper_wide = {{(TREE_W * GROUP_W - COMPARE_W) {1'b0}}, upper};
      lower_wide = {{(TREE_W * GROUP_W - COMPARE_W) {1'b0}}, lower};
      for (group = 0; group < TREE_W; group = group + 1) begin
        above[group] = upper_wide[group*GROUP_W+:GROUP_W] > lower_wide[group*GROUP_W+:GROUP_W];
        equal[group] = upper_wide[group*GROUP_W+:GROUP_W] == lower_wide[group*GROUP_W+:GROUP_W];
      end
      for (width = TREE_W / 2; width >= 1; width = width / 2) begin
        for (group = 0; group < width; group = group + 1) begin
          above[group] = above[2*group+1] | (equal[2*group+1] & above[2*group]);
          equal[group] = equal[2*group+1] & equal[2*group];
        end
      end
      ranks_above = above[0];
    end
  endfunction

  integer                  i;
  integer                  j;
  integer                  p;

  reg     [LEFT*RIGHT-1:0] right_wins;
  reg     [    WORD_W-1:0] word;
  reg                      take;

  // pairwise ranks, the left entry wins a tie
  always @* begin
    for (i = 0; i < LEFT; i = i + 1) begin
      for (j = 0; j < RIGHT; j = j + 1) begin
        right_wins[i*RIGHT+j] = ranks_above(right[j*WORD_W+WORD_W-COMPARE_W+:COMPARE_W],
                                            left[i*WORD_W+WORD_W-COMPARE_W+:COMPARE_W]);
      end
    end
  end

  // Both lists are sorted best first, so the comparison bits of an entry
  // against the other list form a prefix and two of them fix its place.
  always @* begin
    merged = {KEEP * WORD_W{1'b0}};
    for (p = 0; p < KEEP; p = p + 1) begin
      word = {WORD_W{1'b0}};

      for (i = 0; i < LEFT; i = i + 1) begin
        j = p - i;
        if (j >= 0 && j <= RIGHT) begin
          take = 1'b1;
          if (j > 0) begin
            take = take & right_wins[i*RIGHT+j-1];
          end
          if (j < RIGHT) begin
            take = take & ~right_wins[i*RIGHT+j];
          end
          word = word | ({WORD_W{take}} & left[i*WORD_W+:WORD_W]);
        end
      end

      for (j = 0; j < RIGHT; j = j + 1) begin
        i = p - j;
        if (i >= 0 && i <= LEFT) begin
          take = 1'b1;
          if (i > 0) begin
            take = take & ~right_wins[(i-1)*RIGHT+j];
          end
          if (i < LEFT) begin
            take = take & right_wins[i*RIGHT+j];
          end
          word = word | ({WORD_W{take}} & right[j*WORD_W+:WORD_W]);
        end
      end

      merged[p*WORD_W+:WORD_W] = word;
    end
  end

endmodule
