`include "chv_osd_defs.vh"

module chv_osd_cs (
    input wire clk,
    input wire rst_n,

    // job flow
    input  wire                         elim_done,
    input  wire [                  1:0] elim_outcome,
    input  wire                         core_abort,
    input  wire [`CHV_OSD_LAMBDA_W-1:0] job_lambda,
    output wire                         cs_done,

    // elimination array
    input  wire [                 `CHV_OSD_C_W-1:0] cols_used,
    input  wire [               `CHV_OSD_R_MAX-1:0] col_bits,
    input  wire                                     col_pivot,
    input  wire [               `CHV_OSD_R_MAX-1:0] aug_bits,
    input  wire [               `CHV_OSD_R_MAX-1:0] row_pivot,
    input  wire [`CHV_OSD_R_MAX*`CHV_OSD_REL_W-1:0] row_rel,
    output wire                                     cs_rotate,

    // list port b
    output wire [`CHV_OSD_COL_W-1:0] list_b_index,
    input  wire [`CHV_OSD_REL_W-1:0] list_b_rel,

    // best candidate
    output wire [  `CHV_OSD_CAND_W-1:0] best_candidate,
    output wire [  `CHV_OSD_COST_W-1:0] best_cost,
    output wire [  `CHV_OSD_CAND_W-1:0] cand_count,
    output wire [`CHV_OSD_LAMBDA_W-1:0] order_used,
    output wire [   `CHV_OSD_R_MAX-1:0] best_rows,
    output wire [                  1:0] best_flip_valid,
    output wire [ 2*`CHV_OSD_COL_W-1:0] best_flip_index
);

  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam R_MAX = `CHV_OSD_R_MAX;
  localparam C_W = `CHV_OSD_C_W;
  localparam COL_W = `CHV_OSD_COL_W;
  localparam REL_W = `CHV_OSD_REL_W;
  localparam COST_W = `CHV_OSD_COST_W;
  localparam CAND_W = `CHV_OSD_CAND_W;
  localparam LAMBDA_MAX = `CHV_OSD_LAMBDA_MAX;
  localparam LAMBDA_W = `CHV_OSD_LAMBDA_W;
  localparam SLOT_W = LAMBDA_W - 1;
  localparam LEVELS = `CHV_OSD_TREE_LEVELS;
  localparam SUM_W = REL_W + LEVELS;
  localparam FLIP_W = REL_W + 1;
  localparam SIDE_W = CAND_W + 2 + 2 * SLOT_W;
  localparam [LAMBDA_W-1:0] HELD_TWO = 2;
  localparam [SLOT_W-1:0] SLOT_TWO = 2;

  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_CAPTURE = 3'd1;
  localparam [2:0] CS_GENERATE = 3'd2;
  localparam [2:0] CS_DRAIN = 3'd3;
  localparam [2:0] CS_SOLVE = 3'd4;

  localparam [1:0] KIND_EMPTY = 2'd0;
  localparam [1:0] KIND_SINGLE = 2'd1;
  localparam [1:0] KIND_PAIR = 2'd2;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // capture
  reg [COL_W-1:0] position_reg;
  reg [C_W-1:0] rotations_reg;
  reg [LAMBDA_W-1:0] held_reg;
  reg [R_MAX-1:0] cap_bits_reg[0:LAMBDA_MAX-1];
  reg [COL_W-1:0] cap_index_reg[0:LAMBDA_MAX-1];
  reg [REL_W-1:0] cap_rel_reg[0:LAMBDA_MAX-1];
  reg rel_take_reg;
  reg [SLOT_W-1:0] rel_slot_reg;
  reg [COL_W-1:0] rel_index_reg;

  // generator
  reg [1:0] kind_reg;
  reg [SLOT_W-1:0] first_reg;
  reg [SLOT_W-1:0] second_reg;
  reg [CAND_W-1:0] number_reg;

  // tree
  reg [LEVELS:0] valid_reg;
  reg [R_MAX*REL_W-1:0] product_reg;
  reg [FLIP_W-1:0] flip_rel_reg[0:LEVELS-1];
  reg [SIDE_W-1:0] side_reg[0:LEVELS];

  // best
  reg [COST_W-1:0] best_cost_reg;
  reg [CAND_W-1:0] best_number_reg;
  reg best_first_en_reg;
  reg best_second_en_reg;
  reg [SLOT_W-1:0] best_first_reg;
  reg [SLOT_W-1:0] best_second_reg;
  reg [R_MAX-1:0] best_rows_reg;
  reg [1:0] flip_valid_reg;
  reg [2*COL_W-1:0] flip_index_reg;
  reg cs_done_reg;

  wire capturing = (state_reg == CS_CAPTURE);
  wire generating = (state_reg == CS_GENERATE);
  wire [SLOT_W-1:0] last_slot = held_reg[SLOT_W-1:0] - 1'b1;

  // capture of the free columns
  wire capture_take = capturing & ({1'b0, position_reg} < cols_used) & ~col_pivot &
      (held_reg < job_lambda);

  always @(posedge clk) begin
    if (!rst_n) begin
      position_reg <= {COL_W{1'b0}};
      rotations_reg <= {C_W{1'b0}};
      held_reg <= {LAMBDA_W{1'b0}};
      rel_take_reg <= 1'b0;
    end else begin
      rel_take_reg <= capture_take;
      if (elim_done) begin
        position_reg <= cols_used[COL_W-1:0];
        rotations_reg <= {C_W{1'b0}};
        held_reg <= {LAMBDA_W{1'b0}};
      end else if (capturing) begin
        position_reg  <= position_reg + 1'b1;
        rotations_reg <= rotations_reg + 1'b1;
        if (capture_take) begin
          held_reg <= held_reg + 1'b1;
        end
      end
    end
  end

  integer slot;

  always @(posedge clk) begin
    rel_slot_reg  <= held_reg[SLOT_W-1:0];
    rel_index_reg <= position_reg;
    for (slot = 0; slot < LAMBDA_MAX; slot = slot + 1) begin
      if (capture_take && held_reg[SLOT_W-1:0] == slot[SLOT_W-1:0]) begin
        cap_bits_reg[slot]  <= col_bits & row_pivot;
        cap_index_reg[slot] <= position_reg;
      end
      if (rel_take_reg && rel_slot_reg == slot[SLOT_W-1:0]) begin
        cap_rel_reg[slot] <= list_b_rel;
      end
    end
  end

  assign cs_rotate = capturing;
  assign list_b_index = rel_index_reg;

  // candidate order
  wire last_candidate = (kind_reg == KIND_EMPTY) ? (held_reg == {LAMBDA_W{1'b0}}) :
                        (kind_reg == KIND_SINGLE) ? (first_reg == last_slot) && (held_reg < HELD_TWO) :
                        (second_reg == last_slot) && ({1'b0, first_reg} + HELD_TWO == held_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      kind_reg   <= KIND_EMPTY;
      first_reg  <= {SLOT_W{1'b0}};
      second_reg <= {SLOT_W{1'b0}};
      number_reg <= {CAND_W{1'b0}};
    end else if (!generating) begin
      kind_reg   <= KIND_EMPTY;
      first_reg  <= {SLOT_W{1'b0}};
      second_reg <= {SLOT_W{1'b0}};
      number_reg <= {CAND_W{1'b0}};
    end else if (!last_candidate) begin
      number_reg <= number_reg + 1'b1;
      case (kind_reg)
        KIND_EMPTY: kind_reg <= KIND_SINGLE;
        KIND_SINGLE: begin
          if (first_reg == last_slot) begin
            kind_reg   <= KIND_PAIR;
            first_reg  <= {SLOT_W{1'b0}};
            second_reg <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
          end else begin
            first_reg <= first_reg + 1'b1;
          end
        end
        default: begin
          if (second_reg == last_slot) begin
            first_reg  <= first_reg + 1'b1;
            second_reg <= first_reg + SLOT_TWO;
          end else begin
            second_reg <= second_reg + 1'b1;
          end
        end
      endcase
    end
  end

  // first stage, flipped rows and their reliabilities
  wire first_en = (kind_reg != KIND_EMPTY);
  wire second_en = (kind_reg == KIND_PAIR);
  wire [R_MAX-1:0] first_bits = first_en ? cap_bits_reg[first_reg] : {R_MAX{1'b0}};
  wire [R_MAX-1:0] second_bits = second_en ? cap_bits_reg[second_reg] : {R_MAX{1'b0}};
  wire [R_MAX-1:0] flipped = (aug_bits ^ first_bits ^ second_bits) & row_pivot;
  wire [REL_W-1:0] first_rel = first_en ? cap_rel_reg[first_reg] : {REL_W{1'b0}};
  wire [REL_W-1:0] second_rel = second_en ? cap_rel_reg[second_reg] : {REL_W{1'b0}};
  integer row;

  always @(posedge clk) begin
    for (row = 0; row < R_MAX; row = row + 1) begin
      product_reg[row*REL_W+:REL_W] <= flipped[row] ? row_rel[row*REL_W+:REL_W] : {REL_W{1'b0}};
    end
    flip_rel_reg[0] <= {1'b0, first_rel} + {1'b0, second_rel};
    side_reg[0] <= {number_reg, first_en, second_en, first_reg, second_reg};
  end

  always @(posedge clk) begin
    if (!rst_n || core_abort) begin
      valid_reg <= {(LEVELS + 1) {1'b0}};
    end else begin
      valid_reg <= {valid_reg[LEVELS-1:0], generating};
    end
  end

  // adder tree, a register after every level
  genvar level;
  genvar pair;

  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam IN_W = REL_W + level - 1;
      localparam OUT_W = REL_W + level;
      localparam COUNT = R_MAX >> level;
      wire [2*COUNT*IN_W-1:0] sum_in;
      reg  [ COUNT*OUT_W-1:0] sum_reg;

      if (level == 1) begin : g_leaves
        assign sum_in = product_reg;
      end else begin : g_inner
        assign sum_in = g_level[level-1].sum_reg;
      end

      if (level < LEVELS) begin : g_add
        for (pair = 0; pair < COUNT; pair = pair + 1) begin : g_pair
          always @(posedge clk) begin
            sum_reg[pair*OUT_W+:OUT_W] <= {1'b0, sum_in[2*pair*IN_W+:IN_W]} +
                                          {1'b0, sum_in[(2*pair+1)*IN_W+:IN_W]};
          end
        end

        always @(posedge clk) begin
          flip_rel_reg[level] <= flip_rel_reg[level-1];
        end
      end else begin : g_root
        // the flipped free columns join the root adder
        always @(posedge clk) begin
          sum_reg <= {1'b0, sum_in[0+:IN_W]} + {1'b0, sum_in[IN_W+:IN_W]} +
                     {{(OUT_W - FLIP_W) {1'b0}}, flip_rel_reg[level-1]};
        end
      end

      always @(posedge clk) begin
        side_reg[level] <= side_reg[level-1];
      end
    end
  endgenerate

  wire [SUM_W-1:0] tree_cost = g_level[LEVELS].sum_reg;
  wire [COST_W-1:0] cost = {{(COST_W - SUM_W) {1'b0}}, tree_cost};
  wire tree_valid = valid_reg[LEVELS];
  wire [CAND_W-1:0] tree_number = side_reg[LEVELS][SIDE_W-1-:CAND_W];

  // best stage, ties keep the earlier candidate
  always @(posedge clk) begin
    if (!rst_n || elim_done) begin
      best_cost_reg <= {COST_W{1'b1}};
      best_number_reg <= {CAND_W{1'b0}};
      best_first_en_reg <= 1'b0;
      best_second_en_reg <= 1'b0;
      best_first_reg <= {SLOT_W{1'b0}};
      best_second_reg <= {SLOT_W{1'b0}};
    end else if (tree_valid && cost < best_cost_reg) begin
      best_cost_reg <= cost;
      best_number_reg <= tree_number;
      {best_first_en_reg, best_second_en_reg, best_first_reg, best_second_reg} <=
          side_reg[LEVELS][SIDE_W-CAND_W-1:0];
    end
  end

  // best rows and flipped columns
  wire [R_MAX-1:0] best_first_bits = best_first_en_reg ? cap_bits_reg[best_first_reg] :
      {R_MAX{1'b0}};
  wire [R_MAX-1:0] best_second_bits = best_second_en_reg ? cap_bits_reg[best_second_reg] :
      {R_MAX{1'b0}};

  always @(posedge clk) begin
    if (state_reg == CS_SOLVE) begin
      best_rows_reg  <= (aug_bits ^ best_first_bits ^ best_second_bits) & row_pivot;
      flip_valid_reg <= {best_second_en_reg, best_first_en_reg};
      flip_index_reg <= {cap_index_reg[best_second_reg], cap_index_reg[best_first_reg]};
    end
  end

  // control
  always @* begin
    state_next = state_reg;
    case (state_reg)
      CS_IDLE: begin
        if (elim_done && elim_outcome == `CHV_OSD_ELIM_CONSISTENT) begin
          state_next = CS_CAPTURE;
        end
      end
      CS_CAPTURE: begin
        if (rotations_reg == C_MAX - 1) begin
          state_next = CS_GENERATE;
        end
      end
      CS_GENERATE: begin
        if (last_candidate) begin
          state_next = CS_DRAIN;
        end
      end
      CS_DRAIN: begin
        if (valid_reg == {(LEVELS + 1) {1'b0}}) begin
          state_next = CS_SOLVE;
        end
      end
      default: state_next = CS_IDLE;
    endcase
    if (core_abort) begin
      state_next = CS_IDLE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= CS_IDLE;
      cs_done_reg <= 1'b0;
    end else begin
      state_reg   <= state_next;
      cs_done_reg <= (state_reg == CS_SOLVE) & ~core_abort;
    end
  end

  // outputs
  reg [CAND_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n || elim_done) begin
      count_reg <= {CAND_W{1'b0}};
    end else if (generating) begin
      count_reg <= count_reg + 1'b1;
    end
  end

  assign cs_done = cs_done_reg;
  assign best_candidate = best_number_reg;
  assign best_cost = best_cost_reg;
  assign cand_count = count_reg;
  assign order_used = held_reg;
  assign best_rows = best_rows_reg;
  assign best_flip_valid = flip_valid_reg;
  assign best_flip_index = flip_index_reg;

endmodule
