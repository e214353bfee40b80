`include "chv_defs.vh"
`default_nettype none

module chv_bt_search_formal #(
    parameter SNAPSHOTS    = 2,
    parameter SNAP_W       = 1,
    parameter VAR_W        = 10,
    parameter K_LIMIT      = 4,
    parameter BUDGET_LIMIT = 8
) (
    input wire logic clk,
    input wire logic rst_n,

    input wire logic                     job_start,
    input wire logic [ `CHV_DEPTH_W-1:0] depth,
    input wire logic [`CHV_BUDGET_W-1:0] budget,
    input wire logic                     stop,

    input wire logic                search_begin,
    input wire logic [`CHV_U_W-1:0] begin_u,
    input wire logic                trial_end,
    input wire logic                trial_best,
    input wire logic [`CHV_U_W-1:0] trial_best_u,

    input wire logic                        save_en,
    input wire logic [          SNAP_W-1:0] save_level,
    input wire logic [        `CHV_K_W-1:0] save_count,
    input wire logic [`CHV_K_MAX*VAR_W-1:0] save_var,
    input wire logic                        saves_done,

    input wire logic launch
);

  logic                       trial_ready;
  logic                       trial_go;
  logic [          VAR_W-1:0] trial_var;
  logic [         SNAP_W-1:0] level;
  logic [       `CHV_U_W-1:0] level_u;
  logic                       search_over;
  logic [  `CHV_BUDGET_W-1:0] trials;
  logic [      SNAPSHOTS-1:0] forced_mask;
  logic [SNAPSHOTS*VAR_W-1:0] forced_var;

  chv_bt_search #(
      .SNAPSHOTS(SNAPSHOTS),
      .SNAP_W   (SNAP_W),
      .VAR_W    (VAR_W)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (job_start),
      .depth       (depth),
      .budget      (budget),
      .stop        (stop),
      .search_begin(search_begin),
      .begin_u     (begin_u),
      .trial_end   (trial_end),
      .trial_best  (trial_best),
      .trial_best_u(trial_best_u),
      .save_en     (save_en),
      .save_level  (save_level),
      .save_count  (save_count),
      .save_var    (save_var),
      .saves_done  (saves_done),
      .trial_ready (trial_ready),
      .launch      (launch),
      .trial_go    (trial_go),
      .trial_var   (trial_var),
      .level       (level),
      .level_u     (level_u),
      .search_over (search_over),
      .trials      (trials),
      .forced_mask (forced_mask),
      .forced_var  (forced_var)
  );

  // first cycle and job settings
  logic                     first_cycle = 1'b1;
  logic [ `CHV_DEPTH_W-1:0] prev_depth;
  logic [`CHV_BUDGET_W-1:0] prev_budget;
  logic                     prev_job_start;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    prev_depth <= depth;
    prev_budget <= budget;
    prev_job_start <= job_start;
  end

  reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // depth and budget may change in the job_start cycle and the one after, because the run
  // controller loads them at the edge that ends job_start
  settings_held :
  assume property (@(posedge clk) first_cycle || job_start || prev_job_start ||
      (depth == prev_depth && budget == prev_budget));

  depth_legal :
  assume property (@(posedge clk) depth != 0 && depth <= SNAPSHOTS);

  budget_legal :
  assume property (@(posedge clk) budget != 0 && budget <= BUDGET_LIMIT);

  save_legal :
  assume property (@(posedge clk) !save_en ||
      (save_level < SNAPSHOTS && save_count <= K_LIMIT && !saves_done));

  // run controller
  logic started;
  logic in_trial;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      started  <= 1'b0;
      in_trial <= 1'b0;
    end else begin
      if (search_begin) begin
        started <= 1'b1;
      end
      if (trial_go) begin
        in_trial <= 1'b1;
      end else if (trial_end) begin
        in_trial <= 1'b0;
      end
    end
  end

  begin_once :
  assume property (@(posedge clk) !search_begin || (!started && !job_start));

  end_after_go :
  assume property (@(posedge clk) !trial_end || (in_trial && !job_start));

  // trial and decision counters
  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_WAIT = 2'd1;
  localparam [1:0] S_POP = 2'd2;
  localparam [1:0] S_RUN = 2'd3;

  logic [`CHV_BUDGET_W-1:0] go_count;
  logic [              2:0] pop_wait;
  logic                     over_seen;
  logic                     deciding;

  // cycles in which the controller pops, not those in which a candidate waits for its launch
  assign deciding = (dut.state_reg == S_POP) & ~stop & ~trial_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      go_count  <= '0;
      pop_wait  <= '0;
      over_seen <= 1'b0;
    end else begin
      if (trial_go) begin
        go_count <= go_count + 1'b1;
      end
      if (trial_go || search_over) begin
        pop_wait <= '0;
      end else if (deciding) begin
        pop_wait <= pop_wait + 1'b1;
      end
      if (search_over) begin
        over_seen <= 1'b1;
      end
    end
  end

  logic                    checking;
  logic [`CHV_DEPTH_W-1:0] top_level;

  assign checking  = !first_cycle && rst_n && !job_start;
  assign top_level = `CHV_DEPTH_W'(dut.top_reg);

  // launch handshake
  // the run controller saves lists only before the search leaves S_WAIT, never while a
  // candidate waits for its launch
  no_save_while_ready :
  assume property (@(posedge clk) !trial_ready || !save_en);

  logic              prev_ready;
  logic              prev_go;
  logic [SNAP_W-1:0] prev_level;
  logic              prev_checking = 1'b0;

  always_ff @(posedge clk) begin
    prev_checking <= checking;
    prev_ready <= trial_ready;
    prev_go <= trial_go;
    prev_level <= level;
  end

  go_needs_launch :
  assert property (@(posedge clk) !checking || !trial_go || (launch && trial_ready));

  ready_held_until_launch :
  assert property (@(posedge clk) !checking || !prev_checking || !prev_ready || prev_go || stop ||
      (trial_ready && level == prev_level));

  // budget
  trials_match_starts :
  assert property (@(posedge clk) !checking || trials == go_count);

  trials_within_budget :
  assert property (@(posedge clk) !checking || go_count <= budget);

  start_below_budget :
  assert property (@(posedge clk) !checking || !trial_go || go_count < budget);

  // termination
  one_outcome :
  assert property (@(posedge clk) !checking || !(trial_go && search_over));

  decision_within_levels :
  assert property (@(posedge clk) !checking || pop_wait < SNAPSHOTS);

  nothing_after_over :
  assert property (@(posedge clk) !checking || !over_seen || (!trial_go && !search_over));

  over_needs_begin :
  assert property (@(posedge clk) !checking || !(trial_go || search_over) || started);

  level_below_depth :
  assert property (@(posedge clk) !checking || level < depth);

  // controller state invariants
  busy_only_in_search :
  assert property (@(posedge clk) !checking || dut.state_reg == S_IDLE || (started && !over_seen));

  over_after_begin :
  assert property (@(posedge clk) !checking || !over_seen || started);

  running_only_in_trial :
  assert property (@(posedge clk) !checking || in_trial == (dut.state_reg == S_RUN));

  pops_left :
  assert property (@(posedge clk) !checking || (dut.state_reg == S_POP ?
      top_level + pop_wait < SNAPSHOTS : pop_wait == 3'd0));

  push_has_room :
  assert property (@(posedge clk) !checking || !dut.push_reg ||
      (dut.state_reg == S_WAIT && top_level + 1'b1 < depth));

  // reachability
  budget_spent_cover :
  cover property (@(posedge clk) checking && search_over && budget == BUDGET_LIMIT &&
      go_count == BUDGET_LIMIT);

  levels_exhausted_cover :
  cover property (@(posedge clk) checking && search_over && go_count < budget && go_count > 1);

  launch_wait_cover :
  cover property (@(posedge clk) checking && prev_checking && prev_ready && !prev_go && trial_go);

  second_level_cover :
  cover property (@(posedge clk) checking && trial_go && level == SNAPSHOTS - 1);

endmodule

`default_nettype wire
