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
    output wire                                list_valid,
    output wire [                `CHV_K_W-1:0] list_count,
    output wire [`CHV_K_MAX*$clog2(N_MAX)-1:0] list_var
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

  // one merge level per row stage, because a level is a 21-bit compare followed by a wide
  // one-hot select
  localparam SORT_LEVELS = $clog2(K_MAX);
  localparam ROW_LISTS = LANES / K_MAX;
  localparam TREE_LEVELS = $clog2(ROW_LISTS);
  localparam ROW_STAGES = SORT_LEVELS + TREE_LEVELS;

  // A build with fewer lanes than 64 has a shorter tree. Its list is delayed by the missing
  // stages, so that every build hands the list over with the same latency.
  localparam FULL_ROW_STAGES = 6;
  localparam LIST_STAGES = 1 + FULL_ROW_STAGES - ROW_STAGES;

  genvar lane;
  genvar level;
  genvar group;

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

  // row stage control, stage 0 holds the offers
  reg     [ROW_STAGES:0] stage_valid_reg;
  reg     [ROW_STAGES:0] stage_first_reg;
  reg     [ROW_STAGES:0] stage_last_reg;
  reg     [     K_W-1:0] stage_k_reg     [0:ROW_STAGES];

  integer                stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {ROW_STAGES + 1{1'b0}};
      stage_first_reg <= {ROW_STAGES + 1{1'b0}};
      stage_last_reg  <= {ROW_STAGES + 1{1'b0}};
    end else begin
      stage_valid_reg <= {stage_valid_reg[ROW_STAGES-1:0], os_valid};
      stage_first_reg <= {stage_first_reg[ROW_STAGES-1:0], os_valid & os_first_row};
      stage_last_reg  <= {stage_last_reg[ROW_STAGES-1:0], os_valid & os_last_row};
    end
  end

  always @(posedge clk) begin
    if (os_valid) begin
      stage_k_reg[0] <= job_k;
    end
    for (stage = 1; stage <= ROW_STAGES; stage = stage + 1) begin
      if (stage_valid_reg[stage-1]) begin
        stage_k_reg[stage] <= stage_k_reg[stage-1];
      end
    end
  end

  // stage 0
  reg [        LANES-1:0] a_offer_reg;
  reg [  LANES*VAR_W-1:0] a_var_reg;
  reg [LANES*COUNT_W-1:0] a_count_reg;
  reg [       LFSR_W-1:0] a_lfsr_reg;

  always @(posedge clk) begin
    if (os_valid) begin
      a_offer_reg <= offer_kept;
      a_var_reg   <= os_offer_var;
      a_count_reg <= os_offer_count;
      a_lfsr_reg  <= lfsr_reg;
    end
  end

  // sort words
  wire [LANES*WORD_W-1:0] runs[0:SORT_LEVELS];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_word
      localparam [LFSR_W-1:0] LANE_KEY = lane * LANE_KEY_STEP;

      assign runs[0][lane*WORD_W+:WORD_W] = {WORD_W{a_offer_reg[lane]}} & {
        1'b1,
        a_count_reg[lane*COUNT_W+:COUNT_W],
        a_lfsr_reg ^ LANE_KEY,
        ~a_var_reg[lane*VAR_W+:VAR_W]
      };
    end
  endgenerate

  // runs of 2 up to lists of K_MAX, stages 1 to SORT_LEVELS
  generate
    for (level = 0; level < SORT_LEVELS; level = level + 1) begin : g_sort
      localparam RUN = 1 << level;

      wire [LANES*WORD_W-1:0] merged;
      reg  [LANES*WORD_W-1:0] runs_reg;

      for (group = 0; group < LANES / (2 * RUN); group = group + 1) begin : g_run
        chv_osc_merge #(
            .WORD_W   (WORD_W),
            .COMPARE_W(ROW_COMPARE_W),
            .LEFT     (RUN),
            .RIGHT    (RUN),
            .KEEP     (2 * RUN)
        ) u_merge (
            .left  (runs[level][(2*group)*RUN*WORD_W+:RUN*WORD_W]),
            .right (runs[level][(2*group+1)*RUN*WORD_W+:RUN*WORD_W]),
            .merged(merged[group*2*RUN*WORD_W+:2*RUN*WORD_W])
        );
      end

      always @(posedge clk) begin
        if (stage_valid_reg[level]) begin
          runs_reg <= merged;
        end
      end

      assign runs[level+1] = runs_reg;
    end
  endgenerate

  // row list, a tree with the root at node 1 and one stage per depth
  wire [K_MAX*WORD_W-1:0] node[1:2*ROW_LISTS-1];

  generate
    for (group = 0; group < ROW_LISTS; group = group + 1) begin : g_leaf
      assign node[ROW_LISTS+group] = runs[SORT_LEVELS][group*K_MAX*WORD_W+:K_MAX*WORD_W];
    end

    for (group = 1; group < ROW_LISTS; group = group + 1) begin : g_node
      localparam STAGE = ROW_STAGES - ($clog2(group + 1) - 1);

      wire [K_MAX*WORD_W-1:0] merged;
      reg  [K_MAX*WORD_W-1:0] list_reg;

      chv_osc_merge #(
          .WORD_W   (WORD_W),
          .COMPARE_W(ROW_COMPARE_W),
          .LEFT     (K_MAX),
          .RIGHT    (K_MAX),
          .KEEP     (K_MAX)
      ) u_merge (
          .left  (node[2*group]),
          .right (node[2*group+1]),
          .merged(merged)
      );

      always @(posedge clk) begin
        if (stage_valid_reg[STAGE-1]) begin
          list_reg <= merged;
        end
      end

      assign node[group] = list_reg;
    end
  endgenerate

  // running list
  wire                    row_valid;
  wire                    row_first;
  wire                    row_last;
  wire [K_MAX*WORD_W-1:0] row_list;
  reg  [K_MAX*WORD_W-1:0] best_reg;
  wire [K_MAX*WORD_W-1:0] best_base;
  wire [K_MAX*WORD_W-1:0] best_next;

  assign row_valid = stage_valid_reg[ROW_STAGES];
  assign row_first = stage_first_reg[ROW_STAGES];
  assign row_last  = stage_last_reg[ROW_STAGES];
  assign row_list  = node[1];

  assign best_base = row_first ? {K_MAX * WORD_W{1'b0}} : best_reg;

  chv_osc_merge #(
      .WORD_W   (WORD_W),
      .COMPARE_W(WORD_W),
      .LEFT     (K_MAX),
      .RIGHT    (K_MAX),
      .KEEP     (K_MAX)
  ) u_best_merge (
      .left  (best_base),
      .right (row_list),
      .merged(best_next)
  );

  always @(posedge clk) begin
    if (row_valid) begin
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
      final_reg <= row_valid & row_last;
    end
  end

  always @(posedge clk) begin
    if (row_valid & row_last) begin
      final_k_reg <= stage_k_reg[ROW_STAGES];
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

  // list handover, nine cycles after the last row's offer stage in every build
  reg [            LIST_STAGES-1:0] list_valid_reg;
  reg [        LIST_STAGES*K_W-1:0] list_count_reg;
  reg [LIST_STAGES*K_MAX*VAR_W-1:0] list_var_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      list_valid_reg <= {LIST_STAGES{1'b0}};
      list_count_reg <= {LIST_STAGES * K_W{1'b0}};
      list_var_reg   <= {LIST_STAGES * K_MAX * VAR_W{1'b0}};
    end else begin
      list_valid_reg[0] <= final_reg;
      if (final_reg) begin
        list_count_reg[0+:K_W]       <= list_count_next;
        list_var_reg[0+:K_MAX*VAR_W] <= list_var_next;
      end
      for (stage = 1; stage < LIST_STAGES; stage = stage + 1) begin
        list_valid_reg[stage] <= list_valid_reg[stage-1];
        if (list_valid_reg[stage-1]) begin
          list_count_reg[stage*K_W+:K_W] <= list_count_reg[(stage-1)*K_W+:K_W];
          list_var_reg[stage*K_MAX*VAR_W+:K_MAX*VAR_W] <=
              list_var_reg[(stage-1)*K_MAX*VAR_W+:K_MAX*VAR_W];
        end
      end
    end
  end

  assign list_valid = list_valid_reg[LIST_STAGES-1];
  assign list_count = list_count_reg[(LIST_STAGES-1)*K_W+:K_W];
  assign list_var   = list_var_reg[(LIST_STAGES-1)*K_MAX*VAR_W+:K_MAX*VAR_W];

endmodule
