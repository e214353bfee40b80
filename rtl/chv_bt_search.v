`include "chv_defs.vh"

module chv_bt_search #(
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter SNAP_W    = 2,
    parameter VAR_W     = 12
) (
    input wire clk,
    input wire rst_n,

    // job settings
    input wire                     job_start,
    input wire [ `CHV_DEPTH_W-1:0] depth,
    input wire [`CHV_BUDGET_W-1:0] budget,
    input wire                     stop,

    // run ends
    input wire                search_begin,
    input wire [`CHV_U_W-1:0] begin_u,
    input wire                trial_end,
    input wire                trial_best,
    input wire [`CHV_U_W-1:0] trial_best_u,

    // candidate lists of base sweeps
    input wire                        save_en,
    input wire [          SNAP_W-1:0] save_level,
    input wire [        `CHV_K_W-1:0] save_count,
    input wire [`CHV_K_MAX*VAR_W-1:0] save_var,
    input wire                        saves_done,

    // trial launch
    output wire                     trial_ready,
    input  wire                     launch,
    output wire                     trial_go,
    output wire [        VAR_W-1:0] trial_var,
    output wire [       SNAP_W-1:0] level,
    output wire [     `CHV_U_W-1:0] level_u,
    output wire                     search_over,
    output wire [`CHV_BUDGET_W-1:0] trials,

    // forced path
    output wire [      SNAPSHOTS-1:0] forced_mask,
    output wire [SNAPSHOTS*VAR_W-1:0] forced_var
);

  localparam K_W = `CHV_K_W;
  localparam U_W = `CHV_U_W;
  localparam DEPTH_W = `CHV_DEPTH_W;
  localparam BUDGET_W = `CHV_BUDGET_W;
  localparam LIST_W = `CHV_K_MAX * VAR_W;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_WAIT = 2'd1;
  localparam [1:0] S_POP = 2'd2;
  localparam [1:0] S_RUN = 2'd3;

  reg  [          1:0] state_reg;
  reg  [   SNAP_W-1:0] top_reg;
  reg                  push_reg;
  reg  [      U_W-1:0] push_u_reg;
  reg  [ BUDGET_W-1:0] trials_reg;
  reg                  trialing_reg;

  // level stack
  reg  [      U_W-1:0] level_u_reg    [0:SNAPSHOTS-1];
  reg  [   LIST_W-1:0] level_list_reg [0:SNAPSHOTS-1];
  reg  [      K_W-1:0] level_count_reg[0:SNAPSHOTS-1];
  reg  [      K_W-1:0] level_next_reg [0:SNAPSHOTS-1];
  reg  [    VAR_W-1:0] level_cand_reg [0:SNAPSHOTS-1];

  wire [DEPTH_W+1-1:0] top_above;
  wire                 push_room;
  wire                 exhausted;
  wire                 at_bottom;
  wire                 spent;
  wire [      K_W-1:0] next;
  wire [    VAR_W-1:0] candidate;

  assign top_above = {{(DEPTH_W + 1 - SNAP_W) {1'b0}}, top_reg} + 1'b1;
  assign push_room = (top_above < {1'b0, depth});
  assign next = level_next_reg[top_reg];
  assign exhausted = (next >= level_count_reg[top_reg]);
  assign at_bottom = (top_reg == {SNAP_W{1'b0}});
  assign spent = (trials_reg >= budget);
  assign candidate = level_list_reg[top_reg][next[K_W-2:0]*VAR_W+:VAR_W];

  // The candidate waits in S_POP until the run controller has read its prior, so an abort in
  // between ends the search before the trial is counted.
  assign trial_ready = (state_reg == S_POP) & ~stop & ~exhausted & ~spent;
  assign trial_go = trial_ready & launch;
  assign search_over = (state_reg == S_POP) & ~stop & ((exhausted & at_bottom) | (~exhausted & spent));

  // controller
  integer index;

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      state_reg <= S_IDLE;
      top_reg <= {SNAP_W{1'b0}};
      push_reg <= 1'b0;
      trials_reg <= {BUDGET_W{1'b0}};
      trialing_reg <= 1'b0;
      for (index = 0; index < SNAPSHOTS; index = index + 1) begin
        level_count_reg[index] <= {K_W{1'b0}};
        level_next_reg[index]  <= {K_W{1'b0}};
      end
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (search_begin) begin
            top_reg <= {SNAP_W{1'b0}};
            level_u_reg[0] <= begin_u;
            level_next_reg[0] <= {K_W{1'b0}};
            push_reg <= 1'b0;
            state_reg <= S_WAIT;
          end
        end

        S_WAIT: begin
          if (saves_done) begin
            if (push_reg) begin
              top_reg <= top_reg + 1'b1;
              level_u_reg[top_reg+1'b1] <= push_u_reg;
              level_next_reg[top_reg+1'b1] <= {K_W{1'b0}};
            end
            push_reg  <= 1'b0;
            state_reg <= S_POP;
          end
        end

        S_POP: begin
          if (search_over) begin
            state_reg <= S_IDLE;
          end else if (trial_go) begin
            level_next_reg[top_reg] <= next + 1'b1;
            level_cand_reg[top_reg] <= candidate;
            trials_reg <= trials_reg + 1'b1;
            trialing_reg <= 1'b1;
            state_reg <= S_RUN;
          end else if (!stop && exhausted) begin
            top_reg <= top_reg - 1'b1;
          end
        end

        S_RUN: begin
          if (trial_end) begin
            push_reg   <= trial_best & push_room;
            push_u_reg <= trial_best_u;
            state_reg  <= S_WAIT;
          end
        end

        default: state_reg <= S_IDLE;
      endcase

      if (save_en) begin
        level_count_reg[save_level] <= save_count;
      end
    end
  end

  always @(posedge clk) begin
    if (save_en) begin
      level_list_reg[save_level] <= save_var;
    end
  end

  assign trial_var = candidate;
  assign level = top_reg;
  assign level_u = level_u_reg[top_reg];
  assign trials = trials_reg;

  // candidates of the trials that pushed the current levels, and of the current trial
  wire [SNAP_W:0] path_levels;

  assign path_levels = {1'b0, top_reg} + 1'b1;
  assign forced_mask = trialing_reg ? ~({SNAPSHOTS{1'b1}} << path_levels) : {SNAPSHOTS{1'b0}};

  genvar slot;

  generate
    for (slot = 0; slot < SNAPSHOTS; slot = slot + 1) begin : g_forced
      assign forced_var[slot*VAR_W+:VAR_W] = level_cand_reg[slot];
    end
  endgenerate

endmodule
