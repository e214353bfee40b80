`include "chv_defs.vh"

module chv_bt_decide #(
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter SNAP_W    = 2,
    parameter SLOT_W    = 3
) (
    input wire clk,
    input wire rst_n,
    input wire job_start,

    // summary of a sweep or pass of the running job
    input wire                summary,
    input wire                pass,
    input wire                evaluates,
    input wire                phase_plain,
    input wire                capture_on,
    input wire [`CHV_U_W-1:0] sum_unsat,
    input wire [`CHV_U_W-1:0] sum_late,
    input wire [`CHV_U_W-1:0] sum_exact,

    // trial start
    input wire                trial_launch,
    input wire [`CHV_U_W-1:0] launch_u,

    // decisions
    output wire                exact_hit,
    output wire                fast_hit,
    output wire                decided,
    output wire [`CHV_U_W-1:0] best_u,
    output wire                trial_best,
    output wire [`CHV_U_W-1:0] trial_best_u,
    output wire                copy_best_post,
    output wire                copy_best_last,

    // slot map
    input  wire [SNAP_W-1:0] build_level,
    input  wire [SNAP_W-1:0] restore_level,
    output wire [SLOT_W-1:0] restore_slot,
    input  wire              wb_advance,
    output wire              capture_write,
    output wire [SLOT_W-1:0] capture_slot,

    // list saves
    input  wire list_valid,
    output wire save_en,
    output wire saves_done
);

  localparam U_W = `CHV_U_W;
  localparam MIN_W = U_W + 1;
  localparam SLOTS = SNAPSHOTS + 2;
  localparam MAP_W = SLOTS * SLOT_W;
  localparam SPARE_0 = SNAPSHOTS;
  localparam SPARE_1 = SNAPSHOTS + 1;
  localparam SAVES = 5;
  localparam SAVES_W = $clog2(SAVES + 1);

  reg  [  MIN_W-1:0] min_u_reg;
  reg  [  MIN_W-1:0] trial_min_reg;
  reg                trial_best_reg;

  // the spare written by the sweep in flight, the other one is free
  reg                spare_reg;
  reg                capture_reg;
  reg  [  MAP_W-1:0] map_reg;

  reg  [  SAVES-1:0] save_bits_reg;
  reg  [SAVES_W-1:0] save_count_reg;

  wire               exact_zero;
  wire               fast_zero;
  wire               decide;
  wire               new_min;
  wire               trial_lower;
  wire               keep;
  wire [  MIN_W-1:0] count;
  wire [  MIN_W-1:0] min_u_next;
  wire [  MIN_W-1:0] trial_min_next;

  // decision for the sweep before the summary's own
  assign count = {1'b0, sum_exact};
  assign exact_zero = (sum_exact == {U_W{1'b0}});
  assign fast_zero = (sum_unsat == {U_W{1'b0}}) & (sum_late == {U_W{1'b0}});

  assign exact_hit = summary & evaluates & exact_zero;
  assign fast_hit = summary & ~pass & ~exact_hit & fast_zero;
  assign decide = summary & evaluates & ~exact_zero & ~fast_hit;
  assign new_min = decide & (count < min_u_reg);
  assign trial_lower = decide & ~phase_plain & (count < trial_min_reg);
  assign keep = capture_on & (phase_plain ? new_min : trial_lower);

  assign min_u_next = new_min ? count : min_u_reg;
  assign trial_min_next = trial_lower ? count : trial_min_reg;

  assign decided = ~min_u_next[U_W];
  assign best_u = min_u_next[U_W-1:0];
  assign trial_best = trial_best_reg | trial_lower;
  assign trial_best_u = trial_min_next[U_W-1:0];

  // the last array holds the decided sweep until the copy_last of this summary
  assign copy_best_last = exact_hit | new_min;
  assign copy_best_post = fast_hit;

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      min_u_reg <= {MIN_W{1'b1}};
      trial_min_reg <= {MIN_W{1'b1}};
      trial_best_reg <= 1'b0;
    end else if (trial_launch) begin
      trial_min_reg  <= {1'b0, launch_u};
      trial_best_reg <= 1'b0;
    end else begin
      min_u_reg <= min_u_next;
      trial_min_reg <= trial_min_next;
      trial_best_reg <= trial_best;
    end
  end

  // slot map
  reg  [SLOT_W-1:0] level_slot;
  reg  [SLOT_W-1:0] restore_slot_sel;
  wire [SLOT_W-1:0] decided_slot;
  wire [SLOT_W-1:0] free_slot;

  assign decided_slot = spare_reg ? map_reg[SPARE_1*SLOT_W+:SLOT_W] : map_reg[SPARE_0*SLOT_W+:SLOT_W];
  assign free_slot = spare_reg ? map_reg[SPARE_0*SLOT_W+:SLOT_W] : map_reg[SPARE_1*SLOT_W+:SLOT_W];

  integer level;

  always @* begin
    level_slot = map_reg[0+:SLOT_W];
    restore_slot_sel = map_reg[0+:SLOT_W];
    for (level = 1; level < SNAPSHOTS; level = level + 1) begin
      if (build_level == level[SNAP_W-1:0]) begin
        level_slot = map_reg[level*SLOT_W+:SLOT_W];
      end
      if (restore_level == level[SNAP_W-1:0]) begin
        restore_slot_sel = map_reg[level*SLOT_W+:SLOT_W];
      end
    end
  end

  assign restore_slot = restore_slot_sel;

  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        map_reg[slot*SLOT_W+:SLOT_W] <= slot[SLOT_W-1:0];
      end
    end else if (keep) begin
      for (slot = 0; slot < SNAPSHOTS; slot = slot + 1) begin
        if (build_level == slot[SNAP_W-1:0]) begin
          map_reg[slot*SLOT_W+:SLOT_W] <= decided_slot;
        end
      end
      if (spare_reg) begin
        map_reg[SPARE_1*SLOT_W+:SLOT_W] <= level_slot;
      end else begin
        map_reg[SPARE_0*SLOT_W+:SLOT_W] <= level_slot;
      end
    end
  end

  // Every summary decides the spare written since the previous one, so the next sweep or pass
  // always finds the other spare free. Its first row writes in the summary cycle itself.
  always @(posedge clk) begin
    if (!rst_n || job_start || trial_launch) begin
      capture_reg <= 1'b0;
    end else if (summary) begin
      capture_reg <= capture_on;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      spare_reg <= 1'b0;
    end else if (summary) begin
      spare_reg <= !spare_reg;
    end
  end

  assign capture_write = wb_advance & (summary ? capture_on : capture_reg);
  assign capture_slot = summary ? free_slot : decided_slot;

  // list saves owed, one entry per summary, oldest in bit 0
  assign saves_done = (save_count_reg == {SAVES_W{1'b0}});
  assign save_en = list_valid & ~saves_done & save_bits_reg[0];

  // The count is not cleared at job start. A list of the previous job can still be on its way
  // then, and it must meet its own entry, unmarked, so that it is dropped and no save slips.
  always @(posedge clk) begin
    if (!rst_n) begin
      save_bits_reg  <= {SAVES{1'b0}};
      save_count_reg <= {SAVES_W{1'b0}};
    end else begin
      if (list_valid && !saves_done) begin
        save_bits_reg  <= (save_bits_reg >> 1) |
            ({{(SAVES - 1) {1'b0}}, keep} << (save_count_reg - 1'b1));
        save_count_reg <= save_count_reg - 1'b1 + {{(SAVES_W - 1) {1'b0}}, summary};
      end else if (summary) begin
        save_bits_reg  <= save_bits_reg | ({{(SAVES - 1) {1'b0}}, keep} << save_count_reg);
        save_count_reg <= save_count_reg + 1'b1;
      end
      if (job_start) begin
        save_bits_reg <= {SAVES{1'b0}};
      end
    end
  end

endmodule
