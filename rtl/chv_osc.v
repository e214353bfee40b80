`include "chv_defs.vh"

module chv_osc #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    input wire clk,
    input wire rst_n,

    // job settings
    input wire                               seed_load,
    input wire [            `CHV_LFSR_W-1:0] seed,
    input wire [               `CHV_K_W-1:0] job_k,
    input wire [              SNAPSHOTS-1:0] forced_mask,
    input wire [SNAPSHOTS*$clog2(N_MAX)-1:0] forced_var,

    // offer stage
    input wire                           os_valid,
    input wire                           os_parity,
    input wire                           os_first_row,
    input wire                           os_last_row,
    input wire [              LANES-1:0] os_offer,
    input wire [LANES*$clog2(N_MAX)-1:0] os_offer_var,
    input wire [ LANES*`CHV_COUNT_W-1:0] os_offer_count,

    // candidate list
    output reg                                list_valid,
    output reg [                `CHV_K_W-1:0] list_count,
    output reg [`CHV_K_MAX*$clog2(N_MAX)-1:0] list_var
);

  `include "chv_params.vh"

  localparam COUNT_W = `CHV_COUNT_W;
  localparam LFSR_W = `CHV_LFSR_W;
  localparam K_MAX = `CHV_K_MAX;
  localparam K_W = `CHV_K_W;
  localparam [LFSR_W-1:0] LFSR_TAPS = `CHV_LFSR_TAPS;
  localparam [LFSR_W-1:0] LANE_KEY_STEP = 16'h9E37;

  // sort word {valid, count, key, ~var}, a larger word ranks higher
  localparam WORD_W = 1 + COUNT_W + LFSR_W + VAR_W;
  localparam VALID_BIT = WORD_W - 1;

  // keys differ between the lanes of one row, so the row stages leave out the index
  localparam ROW_COMPARE_W = WORD_W - VAR_W;

  // keep at most two merge levels between row stage registers, because each
  // level is a 21-bit compare followed by a wide one-hot select
  localparam HALF = K_MAX / 2;
  localparam HALF_LEVELS = $clog2(HALF);
  localparam A_LEVELS = 2;
  localparam ROW_LISTS = LANES / K_MAX;

  genvar lane;
  genvar level;
  genvar group;
  genvar node;

  // lfsr
  reg  [LFSR_W-1:0] lfsr_reg;
  wire              lfsr_feedback;

  assign lfsr_feedback = ^(lfsr_reg & LFSR_TAPS);

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= {{LFSR_W - 1{1'b0}}, 1'b1};
    end else if (seed_load) begin
      lfsr_reg <= (seed == {LFSR_W{1'b0}}) ? {{LFSR_W - 1{1'b0}}, 1'b1} : seed;
    end else if (os_valid && !os_parity) begin
      lfsr_reg <= {lfsr_reg[LFSR_W-2:0], lfsr_feedback};
    end
  end

  // offer filter
  wire [LANES-1:0] offer_kept;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_filter
      reg     forced;
      integer snapshot;

      always @* begin
        forced = 1'b0;
        for (snapshot = 0; snapshot < SNAPSHOTS; snapshot = snapshot + 1) begin
          forced = forced | (forced_mask[snapshot] &
                             (forced_var[snapshot*VAR_W+:VAR_W] == os_offer_var[lane*VAR_W+:VAR_W]));
        end
      end

      assign offer_kept[lane] = os_offer[lane] & ~forced;
    end
  endgenerate

  // stage a
  reg                     a_valid_reg;
  reg                     a_first_reg;
  reg                     a_last_reg;
  reg [        LANES-1:0] a_offer_reg;
  reg [  LANES*VAR_W-1:0] a_var_reg;
  reg [LANES*COUNT_W-1:0] a_count_reg;
  reg [       LFSR_W-1:0] a_lfsr_reg;
  reg [          K_W-1:0] a_k_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      a_first_reg <= 1'b0;
      a_last_reg  <= 1'b0;
    end else begin
      a_valid_reg <= os_valid;
      a_first_reg <= os_valid & os_first_row;
      a_last_reg  <= os_valid & os_last_row;
    end
  end

  always @(posedge clk) begin
    if (os_valid) begin
      a_offer_reg <= offer_kept;
      a_var_reg   <= os_offer_var;
      a_count_reg <= os_offer_count;
      a_lfsr_reg  <= lfsr_reg;
      a_k_reg     <= job_k;
    end
  end

  // sort words
  wire [LANES*WORD_W-1:0] a_sorted[0:A_LEVELS];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_word
      localparam [LFSR_W-1:0] LANE_KEY = lane * LANE_KEY_STEP;

      assign a_sorted[0][lane*WORD_W+:WORD_W] = {WORD_W{a_offer_reg[lane]}} & {
        1'b1,
        a_count_reg[lane*COUNT_W+:COUNT_W],
        a_lfsr_reg ^ LANE_KEY,
        ~a_var_reg[lane*VAR_W+:VAR_W]
      };
    end
  endgenerate

  // runs of 2 and 4
  generate
    for (level = 0; level < A_LEVELS; level = level + 1) begin : g_a_level
      localparam RUN = 1 << level;

      for (group = 0; group < LANES / (2 * RUN); group = group + 1) begin : g_run
        chv_osc_merge #(
            .WORD_W   (WORD_W),
            .COMPARE_W(ROW_COMPARE_W),
            .LEFT     (RUN),
            .RIGHT    (RUN),
            .KEEP     (2 * RUN)
        ) u_merge (
            .left  (a_sorted[level][(2*group)*RUN*WORD_W+:RUN*WORD_W]),
            .right (a_sorted[level][(2*group+1)*RUN*WORD_W+:RUN*WORD_W]),
            .merged(a_sorted[level+1][group*2*RUN*WORD_W+:2*RUN*WORD_W])
        );
      end
    end
  endgenerate

  // stage b
  reg                    b_valid_reg;
  reg                    b_first_reg;
  reg                    b_last_reg;
  reg [LANES*WORD_W-1:0] b_runs_reg;
  reg [         K_W-1:0] b_k_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      b_first_reg <= 1'b0;
      b_last_reg  <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
      b_first_reg <= a_first_reg;
      b_last_reg  <= a_last_reg;
    end
  end

  always @(posedge clk) begin
    if (a_valid_reg) begin
      b_runs_reg <= a_sorted[A_LEVELS];
      b_k_reg    <= a_k_reg;
    end
  end

  // runs of 8
  wire [LANES*WORD_W-1:0] b_sorted[A_LEVELS:HALF_LEVELS];

  assign b_sorted[A_LEVELS] = b_runs_reg;

  generate
    for (level = A_LEVELS; level < HALF_LEVELS; level = level + 1) begin : g_b_level
      localparam RUN = 1 << level;

      for (group = 0; group < LANES / (2 * RUN); group = group + 1) begin : g_run
        chv_osc_merge #(
            .WORD_W   (WORD_W),
            .COMPARE_W(ROW_COMPARE_W),
            .LEFT     (RUN),
            .RIGHT    (RUN),
            .KEEP     (2 * RUN)
        ) u_merge (
            .left  (b_sorted[level][(2*group)*RUN*WORD_W+:RUN*WORD_W]),
            .right (b_sorted[level][(2*group+1)*RUN*WORD_W+:RUN*WORD_W]),
            .merged(b_sorted[level+1][group*2*RUN*WORD_W+:2*RUN*WORD_W])
        );
      end
    end
  endgenerate

  // lists of K_MAX
  wire [LANES*WORD_W-1:0] b_lists;

  generate
    for (group = 0; group < ROW_LISTS; group = group + 1) begin : g_b_list
      chv_osc_merge #(
          .WORD_W   (WORD_W),
          .COMPARE_W(ROW_COMPARE_W),
          .LEFT     (HALF),
          .RIGHT    (HALF),
          .KEEP     (K_MAX)
      ) u_merge (
          .left  (b_sorted[HALF_LEVELS][(2*group)*HALF*WORD_W+:HALF*WORD_W]),
          .right (b_sorted[HALF_LEVELS][(2*group+1)*HALF*WORD_W+:HALF*WORD_W]),
          .merged(b_lists[group*K_MAX*WORD_W+:K_MAX*WORD_W])
      );
    end
  endgenerate

  // stage c
  reg                    c_valid_reg;
  reg                    c_first_reg;
  reg                    c_last_reg;
  reg [LANES*WORD_W-1:0] c_lists_reg;
  reg [         K_W-1:0] c_k_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_valid_reg <= 1'b0;
      c_first_reg <= 1'b0;
      c_last_reg  <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
      c_first_reg <= b_first_reg;
      c_last_reg  <= b_last_reg;
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      c_lists_reg <= b_lists;
      c_k_reg     <= b_k_reg;
    end
  end

  // row list, a tree with the root at node 1
  wire [K_MAX*WORD_W-1:0] c_node[1:2*ROW_LISTS-1];

  generate
    for (group = 0; group < ROW_LISTS; group = group + 1) begin : g_c_leaf
      assign c_node[ROW_LISTS+group] = c_lists_reg[group*K_MAX*WORD_W+:K_MAX*WORD_W];
    end

    for (node = 1; node < ROW_LISTS; node = node + 1) begin : g_c_node
      chv_osc_merge #(
          .WORD_W   (WORD_W),
          .COMPARE_W(ROW_COMPARE_W),
          .LEFT     (K_MAX),
          .RIGHT    (K_MAX),
          .KEEP     (K_MAX)
      ) u_merge (
          .left  (c_node[2*node]),
          .right (c_node[2*node+1]),
          .merged(c_node[node])
      );
    end
  endgenerate

  // stage d
  reg                    d_valid_reg;
  reg                    d_first_reg;
  reg                    d_last_reg;
  reg [K_MAX*WORD_W-1:0] d_row_reg;
  reg [         K_W-1:0] d_k_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      d_valid_reg <= 1'b0;
      d_first_reg <= 1'b0;
      d_last_reg  <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
      d_first_reg <= c_first_reg;
      d_last_reg  <= c_last_reg;
    end
  end

  always @(posedge clk) begin
    if (c_valid_reg) begin
      d_row_reg <= c_node[1];
      d_k_reg   <= c_k_reg;
    end
  end

  // running list
  reg  [K_MAX*WORD_W-1:0] best_reg;
  wire [K_MAX*WORD_W-1:0] best_base;
  wire [K_MAX*WORD_W-1:0] best_next;

  assign best_base = d_first_reg ? {K_MAX * WORD_W{1'b0}} : best_reg;

  chv_osc_merge #(
      .WORD_W   (WORD_W),
      .COMPARE_W(WORD_W),
      .LEFT     (K_MAX),
      .RIGHT    (K_MAX),
      .KEEP     (K_MAX)
  ) u_best_merge (
      .left  (best_base),
      .right (d_row_reg),
      .merged(best_next)
  );

  always @(posedge clk) begin
    if (d_valid_reg) begin
      best_reg <= best_next;
    end
  end

  // final list
  reg           final_reg;
  reg [K_W-1:0] final_k_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      final_reg <= 1'b0;
    end else begin
      final_reg <= d_valid_reg & d_last_reg;
    end
  end

  always @(posedge clk) begin
    if (d_valid_reg & d_last_reg) begin
      final_k_reg <= d_k_reg;
    end
  end

  integer                   entry;
  reg     [      K_MAX-1:0] list_keep;
  reg     [        K_W-1:0] list_count_next;
  reg     [K_MAX*VAR_W-1:0] list_var_next;

  always @* begin
    list_count_next = {K_W{1'b0}};
    list_var_next   = {K_MAX * VAR_W{1'b0}};
    for (entry = 0; entry < K_MAX; entry = entry + 1) begin
      list_keep[entry] = best_reg[entry*WORD_W+VALID_BIT] & (entry < final_k_reg);
      list_count_next = list_count_next + {{K_W - 1{1'b0}}, list_keep[entry]};
      list_var_next[entry*VAR_W+:VAR_W] = {VAR_W{list_keep[entry]}} &
                                          ~best_reg[entry*WORD_W+:VAR_W];
    end
  end

  // list_valid six cycles after the last row's offer stage
  always @(posedge clk) begin
    if (!rst_n) begin
      list_valid <= 1'b0;
      list_count <= {K_W{1'b0}};
      list_var   <= {K_MAX * VAR_W{1'b0}};
    end else begin
      list_valid <= final_reg;
      if (final_reg) begin
        list_count <= list_count_next;
        list_var   <= list_var_next;
      end
    end
  end

endmodule
