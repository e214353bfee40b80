`include "chv_defs.vh"
`default_nettype none

module chv_bt_decide_formal #(
    parameter SNAPSHOTS = 2,
    parameter SNAP_W    = 1,
    parameter SLOT_W    = 2
) (
    input wire logic clk,
    input wire logic rst_n,
    input wire logic job_start,

    input wire logic                summary,
    input wire logic                pass,
    input wire logic                evaluates,
    input wire logic                phase_plain,
    input wire logic                capture_on,
    input wire logic [`CHV_U_W-1:0] sum_unsat,
    input wire logic [`CHV_U_W-1:0] sum_late,
    input wire logic [`CHV_U_W-1:0] sum_exact,

    input wire logic                trial_launch,
    input wire logic [`CHV_U_W-1:0] launch_u,

    input wire logic [SNAP_W-1:0] build_level,
    input wire logic [SNAP_W-1:0] restore_level,
    input wire logic              wb_advance,
    input wire logic              list_valid
);

  localparam SLOTS = SNAPSHOTS + 2;

  logic                exact_hit;
  logic                fast_hit;
  logic                decided;
  logic [`CHV_U_W-1:0] best_u;
  logic                trial_best;
  logic [`CHV_U_W-1:0] trial_best_u;
  logic                copy_best_post;
  logic                copy_best_last;
  logic [  SLOT_W-1:0] restore_slot;
  logic                capture_write;
  logic [  SLOT_W-1:0] capture_slot;
  logic                save_en;
  logic                saves_done;

  chv_bt_decide #(
      .SNAPSHOTS(SNAPSHOTS),
      .SNAP_W   (SNAP_W),
      .SLOT_W   (SLOT_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .summary       (summary),
      .pass          (pass),
      .evaluates     (evaluates),
      .phase_plain   (phase_plain),
      .capture_on    (capture_on),
      .sum_unsat     (sum_unsat),
      .sum_late      (sum_late),
      .sum_exact     (sum_exact),
      .trial_launch  (trial_launch),
      .launch_u      (launch_u),
      .exact_hit     (exact_hit),
      .fast_hit      (fast_hit),
      .decided       (decided),
      .best_u        (best_u),
      .trial_best    (trial_best),
      .trial_best_u  (trial_best_u),
      .copy_best_post(copy_best_post),
      .copy_best_last(copy_best_last),
      .build_level   (build_level),
      .restore_level (restore_level),
      .restore_slot  (restore_slot),
      .wb_advance    (wb_advance),
      .capture_write (capture_write),
      .capture_slot  (capture_slot),
      .list_valid    (list_valid),
      .save_en       (save_en),
      .saves_done    (saves_done)
  );

  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  // the run controller never launches a trial in a summary cycle
  launch_apart :
  assume property (@(posedge clk) !(trial_launch && summary));

  // slots written since the last summary hold the sweep that the next summary decides
  logic [ SLOTS-1:0] undecided = '0;
  logic              prev_write = 1'b0;
  logic [SLOT_W-1:0] prev_slot = '0;
  logic              checking;

  assign checking = !first_cycle && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      undecided <= '0;
    end else if (summary) begin
      undecided <= capture_write ? (SLOTS'(1) << capture_slot) : '0;
    end else if (capture_write) begin
      undecided <= undecided | (SLOTS'(1) << capture_slot);
    end
    prev_write <= capture_write && rst_n;
    prev_slot  <= capture_slot;
  end

  function automatic logic is_level(input logic [SLOTS*SLOT_W-1:0] map,
                                    input logic [SLOT_W-1:0] slot);
    is_level = 1'b0;
    for (int level = 0; level < SNAPSHOTS; level++) begin
      if (map[level*SLOT_W+:SLOT_W] == slot) is_level = 1'b1;
    end
  endfunction

  function automatic logic is_permutation(input logic [SLOTS*SLOT_W-1:0] map);
    logic [SLOTS-1:0] seen;
    seen = '0;
    for (int index = 0; index < SLOTS; index++) begin
      seen = seen | (SLOTS'(1) << map[index*SLOT_W+:SLOT_W]);
    end
    is_permutation = &seen;
  endfunction

  map_permutation :
  assert property (@(posedge clk) !checking || is_permutation(dut.map_reg));

  capture_not_a_level :
  assert property (@(posedge clk) !checking || !capture_write || !is_level(
      dut.map_reg, capture_slot
  ));

  capture_not_swapped_in :
  assert property (@(posedge clk) !checking || !prev_write || !is_level(dut.map_reg, prev_slot));

  capture_not_decided_now :
  assert property (@(posedge clk) !checking || !summary || !capture_write || !undecided[capture_slot]);

  one_undecided_slot :
  assert property (@(posedge clk) !checking || (undecided & (undecided - 1'b1)) == '0);

  undecided_is_spare_in_use :
  assert property (@(posedge clk) !checking || undecided == '0 ||
      undecided == (SLOTS'(1) << (dut.spare_reg ? dut.map_reg[(SNAPSHOTS+1)*SLOT_W+:SLOT_W] :
      dut.map_reg[SNAPSHOTS*SLOT_W+:SLOT_W])));

  restore_from_level :
  assert property (@(posedge clk) !checking ||
      restore_slot == dut.map_reg[restore_level*SLOT_W+:SLOT_W]);

  one_best_source :
  assert property (@(posedge clk) !checking || !(copy_best_post && copy_best_last));

  // reachability
  swap_cover :
  cover property (@(posedge clk) checking && dut.keep && capture_write);

  second_swap_cover :
  cover property (@(posedge clk) checking && dut.keep && dut.map_reg[0+:SLOT_W] != 0 &&
      dut.map_reg[SLOT_W+:SLOT_W] != 1);

endmodule

`default_nettype wire
