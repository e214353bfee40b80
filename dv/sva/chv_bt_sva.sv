`include "chv_defs.vh"
`default_nettype none

module chv_bt_sva #(
    parameter ROW_W         = 9,
    parameter W_W           = 9,
    parameter SLOTS_W       = 7,
    parameter PERF_CYCLES_W = 10,
    parameter PERF_SLOTS_W  = 15,
    parameter SNAPSHOTS     = 4,
    parameter SNAP_W        = 2,
    parameter SLOT_W        = 3,
    parameter SNAP_DATA_W   = 800
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            job_start,
    input wire                            run_active,
    input wire                            run_decoding,
    input wire                            result_done,
    input wire                            abort_run,
    input wire                            pipe_adv_front,
    input wire                            pipe_adv_back,
    input wire                            rd_stall,
    input wire                            wb_hold,
    input wire                            drop,
    input wire                            decide_go,
    input wire                            is_valid,
    input wire                            is_parity,
    input wire [                 W_W-1:0] code_w,
    input wire [               ROW_W-1:0] is_row,
    input wire                            de_valid,
    input wire [               ROW_W-1:0] de_row,
    input wire                            de_parity,
    input wire [             SLOTS_W-1:0] de_slots,
    input wire                            rd_valid,
    input wire [               ROW_W-1:0] rd_row,
    input wire                            rd_parity,
    input wire                            sc_valid,
    input wire                            wb_valid,
    input wire [               ROW_W-1:0] wb_row,
    input wire                            wb_first,
    input wire                            wb_parity,
    input wire                            pa_valid,
    input wire                            os_valid,
    input wire                            sum_valid,
    input wire                            running,
    input wire                            pass_active,
    input wire                            copy_last,
    input wire                            copy_best_post,
    input wire                            copy_best_last,
    input wire                            prior_rd_en,
    input wire                            init_wr_en,
    input wire                            res_valid,
    input wire [                     7:0] run_limit,
    input wire                            sweep_start,
    input wire                            perf_sweep,
    input wire [       PERF_CYCLES_W-1:0] perf_cycles,
    input wire [        PERF_SLOTS_W-1:0] perf_slots,
    input wire                            record_push,
    input wire [                     2:0] record_count,
    input wire                            boundary,
    input wire                            snap_read,
    input wire                            snap_write,
    input wire                            de_restore,
    input wire                            rd_restore,
    input wire [         SNAP_DATA_W-1:0] snap_rdata,
    input wire [         SNAP_DATA_W-1:0] rd_snap,
    input wire                            capture_reg,
    input wire [              SNAP_W-1:0] read_level,
    input wire [              SLOT_W-1:0] read_slot,
    input wire [              SLOT_W-1:0] write_slot,
    input wire [(SNAPSHOTS+2)*SLOT_W-1:0] slot_map,
    input wire                            map_swap,
    input wire                            summary,
    input wire                            restore_sweep,
    input wire [                     2:0] depth,
    input wire [                    15:0] budget,
    input wire [                    15:0] trials,
    input wire                            trial_go,
    input wire                            trial_ready,
    input wire                            launch_state,
    input wire                            stop,
    input wire                            search_busy,
    input wire [              SNAP_W-1:0] level,
    input wire                            list_valid,
    input wire                            save_en,
    input wire [                     2:0] saves_owed
);
  // checks that look back a cycle start two edges after reset release, since
  // rst_n may rise on a clock edge and the past sample would predate the reset
  logic reset_settled = 1'b0;
  logic reset_released = 1'b0;
  always @(posedge clk) begin
    reset_released <= rst_n;
    reset_settled  <= reset_released && rst_n;
  end

  // sweep bookkeeping of the running job
  int unsigned first_rows_written;
  int unsigned decisions;
  int unsigned sweeps_issued;
  int unsigned results_owed;
  int unsigned run_sweeps_issued;
  int unsigned boundary_cycles;

  wire first_write = wb_valid & pipe_adv_back & wb_first & ~wb_parity;
  wire sweep_decision = sum_valid & running & ~pass_active;
  wire first_issue = is_valid & pipe_adv_front & ~is_parity & (is_row == 0);
  wire handover = res_valid;

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      first_rows_written <= 0;
      decisions <= 0;
      sweeps_issued <= 0;
    end else begin
      first_rows_written <= first_rows_written + first_write;
      decisions <= decisions + sweep_decision;
      sweeps_issued <= sweeps_issued + first_issue;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || sweep_start) begin
      run_sweeps_issued <= 0;
    end else begin
      run_sweeps_issued <= run_sweeps_issued + first_issue;
    end
  end

  // per-sweep totals, indexed by sweep number modulo 8
  int unsigned cycle_now;
  int unsigned sweeps_started;
  int unsigned sweeps_ended;
  int unsigned sweeps_decoded;
  int unsigned sweeps_reported;
  int unsigned first_issue_cycle[8];
  int unsigned last_issue_cycle[8];
  int unsigned slot_total[8];

  wire row_issue = is_valid & pipe_adv_front & ~is_parity & ~drop;
  wire row_decode = de_valid & pipe_adv_front & ~de_parity & ~drop;
  wire [2:0] report_index = sweeps_reported[2:0];
  wire [31:0] expected_cycles = last_issue_cycle[report_index] - first_issue_cycle[report_index] + 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_now <= 0;
    end else begin
      cycle_now <= cycle_now + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      sweeps_started  <= 0;
      sweeps_ended    <= 0;
      sweeps_decoded  <= 0;
      sweeps_reported <= 0;
    end else begin
      if (row_issue && is_row == 0) begin
        first_issue_cycle[sweeps_started%8] <= cycle_now;
        sweeps_started <= sweeps_started + 1;
      end
      if (row_issue && is_row == code_w - 1) begin
        last_issue_cycle[sweeps_ended%8] <= cycle_now;
        sweeps_ended <= sweeps_ended + 1;
      end
      if (row_decode) begin
        slot_total[sweeps_decoded%8] <= (de_row == 0 ? 0 : slot_total[sweeps_decoded%8]) + de_slots;
        if (de_row == code_w - 1) sweeps_decoded <= sweeps_decoded + 1;
      end
      sweeps_reported <= sweeps_reported + perf_sweep;
    end
  end

  // Drain from the issue of the last row of a sweep or pass to its summary. A sweep adds up to
  // three cycles (the row ahead stalling, its own first row held at WB, its own stall), and two
  // when W = 1, where the first row is never held. A pass adds none.
  int unsigned ends_issued;
  int unsigned ends_summed;
  int unsigned end_issue_cycle[8];
  int unsigned phase_end_cycle;

  wire end_issue = is_valid & pipe_adv_front & ~drop & (is_row == code_w - 1);
  wire [31:0] drain = cycle_now - end_issue_cycle[ends_summed%8];
  wire [31:0] extra_drain_max = (code_w == 1) ? 2 : 3;
  wire [31:0] drain_max = pass_active ? 6 : 6 + extra_drain_max;
  wire [31:0] since_phase_end = cycle_now - phase_end_cycle;
  wire restore_issue = snap_read & (is_row == 0);
  wire natural_end = drop & ~stop & (running | boundary);

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      ends_issued <= 0;
      ends_summed <= 0;
    end else begin
      if (end_issue) begin
        end_issue_cycle[ends_issued%8] <= cycle_now;
        ends_issued <= ends_issued + 1;
      end
      ends_summed <= ends_summed + summary;
    end
  end

  always @(posedge clk) begin
    if (end_issue && !is_parity) begin
      phase_end_cycle <= cycle_now;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !boundary) begin
      boundary_cycles <= 0;
    end else begin
      boundary_cycles <= boundary_cycles + 1;
    end
  end

  // lists of the previous job still owed at a job start
  int unsigned stale_lists;

  always @(posedge clk) begin
    if (!rst_n) begin
      stale_lists <= 0;
    end else if (job_start) begin
      stale_lists <= saves_owed - (list_valid && saves_owed != 0);
    end else if (list_valid && stale_lists != 0) begin
      stale_lists <= stale_lists - 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      results_owed <= 0;
    end else begin
      results_owed <= results_owed + job_start - handover;
    end
  end

  // advance enables
  adv_back_is_not_hold :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_adv_back == !wb_hold);

  adv_front_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_adv_front == (pipe_adv_back && !rd_stall));

  // stage valids
  de_loads :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      pipe_adv_front && !drop |=> de_valid == $past(
      is_valid
  ));

  de_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !pipe_adv_front && !drop |=> de_valid == $past(
      de_valid
  ) && (!de_valid || $stable(
      de_row
  )));

  rd_loads :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      pipe_adv_front && !drop |=> rd_valid == $past(
      de_valid
  ));

  rd_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !pipe_adv_front && !drop |=> rd_valid == $past(
      rd_valid
  ) && (!rd_valid || $stable(
      rd_row
  )));

  sc_loads :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) pipe_adv_back && !drop |=> sc_valid == $past(
      rd_valid && !rd_stall
  ));

  sc_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !pipe_adv_back && !drop |=> sc_valid == $past(
      sc_valid
  ));

  wb_loads :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) pipe_adv_back && !drop |=> wb_valid == $past(
      sc_valid
  ));

  wb_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !pipe_adv_back && !drop |=> wb_valid && $stable(
      wb_row
  ));

  pa_follows_wb :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) 1'b1 |=> pa_valid == $past(
      wb_valid && pipe_adv_back && !drop
  ));

  os_follows_pa :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) 1'b1 |=> os_valid == $past(
      pa_valid
  ));

  drop_clears :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      drop |=> !is_valid && !de_valid && !rd_valid && !sc_valid && !wb_valid);

  parity_rows_never_stall :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_parity |-> !rd_stall);

  // hold at WB
  hold_only_first_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_hold |-> wb_valid && wb_first && (wb_row == 0));

  first_row_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_write |-> (first_rows_written <= decisions + sweep_decision));

  first_row_waits_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_write && (first_rows_written > decisions) |-> decide_go);

  issue_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) first_issue |-> run_sweeps_issued < run_limit);

  // snapshots
  localparam SLOTS = SNAPSHOTS + 2;

  function automatic bit map_is_permutation(input logic [SLOTS*SLOT_W-1:0] map);
    bit [SLOTS-1:0] seen;
    seen = '0;
    for (int index = 0; index < SLOTS; index++) begin
      int slot;
      slot = map[index*SLOT_W+:SLOT_W];
      if (slot >= SLOTS || seen[slot]) return 1'b0;
      seen[slot] = 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic bit slot_is_level(input logic [SLOTS*SLOT_W-1:0] map, input int slot);
    for (int level = 0; level < SNAPSHOTS; level++) begin
      if (map[level*SLOT_W+:SLOT_W] == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Each physical slot records the summary that decides the sweep it holds. Writes between two
  // summaries belong to the sweep decided at the next one, writes in a summary cycle to the one
  // after.
  int unsigned summaries_seen;
  int unsigned slot_decider[SLOTS];
  bit [SLOTS-1:0] slot_undecided;
  wire [31:0] write_decider = summaries_seen + 1 + (summary ? 1 : 0);
  wire write_hits_undecided = slot_undecided[write_slot] && slot_decider[write_slot] != write_decider;

  always @(posedge clk) begin
    if (!rst_n || job_start) begin
      summaries_seen <= 0;
      slot_undecided <= '0;
    end else begin
      if (summary) begin
        summaries_seen <= summaries_seen + 1;
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (slot_decider[slot] == summaries_seen + 1) slot_undecided[slot] <= 1'b0;
        end
      end
      if (snap_write) begin
        slot_decider[write_slot]   <= write_decider;
        slot_undecided[write_slot] <= 1'b1;
      end
    end
  end

  slot_map_is_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) map_is_permutation(slot_map));

  map_changes_only_by_swap :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) !$past(
      map_swap
  ) |-> $stable(
      slot_map
  ));

  capture_never_writes_a_level :
  assert property (@(posedge clk) disable iff (!rst_n) snap_write |-> !slot_is_level(
      slot_map, write_slot
  ));

  capture_never_becomes_a_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      snap_write |=> !slot_is_level(
      slot_map, $past(write_slot)
  ));

  capture_never_writes_undecided :
  assert property (@(posedge clk) disable iff (!rst_n) snap_write |-> !write_hits_undecided);

  restore_slot_of_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_read |-> read_level < depth && read_slot == slot_map[read_level*SLOT_W+:SLOT_W]);

  capture_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) snap_write |-> write_slot < SLOTS);

  one_port_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(snap_read && snap_write));

  no_capture_in_restore_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) snap_write && !sum_valid |-> !restore_sweep);

  no_restore_while_capturing :
  assert property (@(posedge clk) disable iff (!rst_n) snap_read |-> !capture_reg);

  // restore read in IS, data registered at the end of DE
  restore_on_drained_pipe :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_read && is_row == 0 |-> !de_valid && !rd_valid && !sc_valid && !wb_valid);

  no_capture_behind_restore :
  assert property (@(posedge clk) disable iff (!rst_n) de_restore || rd_restore |-> !snap_write);

  restore_data_held_in_de :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      de_restore && !pipe_adv_front |=> snap_rdata === $past(
      snap_rdata
  ));

  restore_data_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      de_restore && pipe_adv_front |=> rd_snap === $past(
      snap_rdata
  ));

  restore_data_held_in_rd :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      rd_restore && !pipe_adv_front |=> rd_snap === $past(
      rd_snap
  ));

  // search bounds
  trials_within_budget :
  assert property (@(posedge clk) disable iff (!rst_n) run_decoding |-> trials <= budget);

  trial_only_below_budget :
  assert property (@(posedge clk) disable iff (!rst_n) trial_go |-> trials < budget);

  go_only_at_launch :
  assert property (@(posedge clk) disable iff (!rst_n) trial_go |-> launch_state && trial_ready);

  ready_held_until_launch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      trial_ready && !trial_go |=> stop || (trial_ready && $stable(
      level
  )));

  level_below_depth :
  assert property (@(posedge clk) disable iff (!rst_n) search_busy |-> level < depth);

  // wait for the pass list (10), at most SNAPSHOTS - 1 pops, the ready cycle, the prior read and
  // the launch
  boundary_fits_restore_window :
  assert property (@(posedge clk) disable iff (!rst_n) boundary_cycles <= 12 + SNAPSHOTS);

  summary_after_last_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      summary |-> ends_summed < ends_issued && drain >= 6 && drain <= drain_max);

  // from the issue of a phase's last row, W + 26 + e + p cycles to the issue of the next trial's
  // first row and W + 23 + e + p to the end of the job, with p at most SNAPSHOTS - 1 pops
  restore_window_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_issue |-> since_phase_end <= code_w + 26 + extra_drain_max + SNAPSHOTS - 1);

  restore_window_within_ic :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore_issue |-> since_phase_end - 1 <= 2 * code_w + 25 + SNAPSHOTS);

  final_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      natural_end |-> since_phase_end <= code_w + 23 + extra_drain_max + SNAPSHOTS - 1);

  // also across a job start, when a list of the ended job may still be on its way
  saves_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) list_valid |-> saves_owed != 0);

  stale_list_never_saved :
  assert property (@(posedge clk) disable iff (!rst_n) save_en && !job_start |-> stale_lists == 0);

  saves_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) saves_owed <= 5);

  // decisions and copies
  copies_only_at_decisions :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_last || copy_best_post || copy_best_last |-> sum_valid && running);

  copy_last_every_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) copy_last == sweep_decision);

  one_best_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_best_post && copy_best_last));

  summary_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> running);

  // job lifetime
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !run_active);

  active_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) job_start |=> run_active && run_decoding);

  result_once_per_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      (results_owed <= 1) && (!handover || results_owed == 1));

  start_after_handover :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> results_owed == 0);

  res_valid_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) res_valid |=> !res_valid);

  decoding_ends_at_handover :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) handover |=> !run_decoding && run_active);

  idle_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      result_done && run_active && !run_decoding |=> !run_active);

  init_only_when_decoding :
  assert property (@(posedge clk) disable iff (!rst_n) prior_rd_en |-> run_decoding && !is_valid);

  init_write_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) init_wr_en |-> $past(
      prior_rd_en
  ));

  // performance totals
  perf_at_sweep_decisions :
  assert property (@(posedge clk) disable iff (!rst_n) perf_sweep == sweep_decision);

  perf_sweep_fully_decoded :
  assert property (@(posedge clk) disable iff (!rst_n) perf_sweep |-> sweeps_reported < sweeps_decoded);

  perf_slots_sum_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      perf_sweep |-> perf_slots == slot_total[report_index]);

  perf_cycles_span_issue :
  assert property (@(posedge clk) disable iff (!rst_n) perf_sweep |-> perf_cycles == expected_cycles);

  perf_cycles_cover_rows :
  assert property (@(posedge clk) disable iff (!rst_n) perf_sweep |-> perf_cycles >= code_w);

  sweeps_in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) sweeps_started - sweeps_reported < 8);

  record_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_push && !perf_sweep |-> record_count < 5);

  record_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) perf_sweep |-> record_count != 0);

  // coverage of the short-table cases
  hold_cover :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_settled) wb_hold ##1 pipe_adv_back && wb_valid);

  drop_held_row_cover :
  cover property (@(posedge clk) disable iff (!rst_n) drop && wb_hold);

  push_cover :
  cover property (@(posedge clk) disable iff (!rst_n) trial_go && level != 0);

  trial_swap_cover :
  cover property (@(posedge clk) disable iff (!rst_n) map_swap && trials != 0);

  pass_capture_cover :
  cover property (@(posedge clk) disable iff (!rst_n) snap_write && wb_parity);

  deep_record_queue_cover :
  cover property (@(posedge clk) disable iff (!rst_n) record_count >= 3);

  drain_of_three_cover :
  cover property (@(posedge clk) disable iff (!rst_n) summary && !pass_active && drain == 9);

  abort_cover :
  cover property (@(posedge clk) disable iff (!rst_n) abort_run && running);

endmodule

bind chv_bt chv_bt_sva #(
    .ROW_W        (ROW_W),
    .W_W          (W_W),
    .SLOTS_W      (SLOTS_W),
    .PERF_CYCLES_W(PERF_CYCLES_W),
    .PERF_SLOTS_W (PERF_SLOTS_W),
    .SNAPSHOTS    (SNAPSHOTS),
    .SNAP_W       (SNAP_W),
    .SLOT_W       (SLOT_W),
    .SNAP_DATA_W  (CS_ROW_W + LANES * `CHV_POST_W)
) u_bt_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job_start),
    .run_active    (run_active),
    .run_decoding  (run_decoding),
    .result_done   (result_done),
    .abort_run     (abort_run),
    .pipe_adv_front(pipe_adv_front),
    .pipe_adv_back (pipe_adv_back),
    .rd_stall      (rd_stall),
    .wb_hold       (u_pipe.wb_hold),
    .drop          (drop),
    .decide_go     (decide_go),
    .is_valid      (is_valid),
    .is_parity     (u_pipe.issue_parity_reg),
    .code_w        (code_w),
    .is_row        (is_row),
    .de_valid      (de_valid),
    .de_row        (de_row),
    .de_parity     (u_pipe.de_parity_reg),
    .de_slots      (de_slots),
    .rd_valid      (rd_valid),
    .rd_row        (rd_row),
    .rd_parity     (rd_parity),
    .sc_valid      (sc_valid),
    .wb_valid      (wb_valid),
    .wb_row        (wb_row),
    .wb_first      (u_pipe.wb_first_reg),
    .wb_parity     (wb_parity),
    .pa_valid      (pa_valid),
    .os_valid      (os_valid),
    .sum_valid     (sum_valid),
    .running       (running),
    .pass_active   (pass_reg),
    .copy_last     (copy_last),
    .copy_best_post(copy_best_post),
    .copy_best_last(copy_best_last),
    .prior_rd_en   (prior_rd_en),
    .init_wr_en    (init_wr_en),
    .res_valid     (res_valid),
    .run_limit     (run_limit_reg),
    .sweep_start   (sweep_start),
    .perf_sweep    (perf_sweep),
    .perf_cycles   (perf_cycles),
    .perf_slots    (perf_slots),
    .record_push   (u_pipe.record_push),
    .record_count  (u_pipe.record_count_reg),
    .boundary      (searching || state_reg == ST_PRIOR || state_reg == ST_LAUNCH),
    .snap_read     (snap_read),
    .snap_write    (snap_write),
    .de_restore    (u_pipe.de_valid_reg && u_pipe.de_restore_reg),
    .rd_restore    (rd_restore),
    .snap_rdata    (u_snap.rdata),
    .rd_snap       ({rd_snap_post, rd_snap_cs}),
    .capture_reg   (u_decide.capture_reg),
    .read_level    (run_level_reg),
    .read_slot     (restore_slot),
    .write_slot    (capture_slot),
    .slot_map      (u_decide.map_reg),
    .map_swap      (u_decide.keep),
    .summary       (summary),
    .restore_sweep (!run_plain_reg && !pass_reg && run_sweep_reg == 0),
    .depth         (depth_reg),
    .budget        (budget_reg),
    .trials        (res_trials),
    .trial_go      (trial_go),
    .trial_ready   (trial_ready),
    .launch_state  (state_reg == ST_LAUNCH),
    .stop          (abort_now),
    .search_busy   (u_search.state_reg != 0),
    .level         (u_search.top_reg),
    .list_valid    (list_valid),
    .save_en       (save_en),
    .saves_owed    (u_decide.save_count_reg)
);

`default_nettype wire
