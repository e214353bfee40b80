`default_nettype none

module chv_osc_sva #(
    parameter LANES     = 64,
    parameter SNAPSHOTS = 4,
    parameter VAR_W     = 12,
    parameter WORD_W    = 33,
    parameter K_MAX     = 16
) (
    input wire logic clk,
    input wire logic rst_n,

    input wire logic                       seed_load,
    input wire logic [               15:0] seed,
    input wire logic [                4:0] job_k,
    input wire logic [      SNAPSHOTS-1:0] forced_mask,
    input wire logic [SNAPSHOTS*VAR_W-1:0] forced_var,

    input wire logic                   os_valid,
    input wire logic                   os_parity,
    input wire logic                   os_last_row,
    input wire logic [      LANES-1:0] os_offer,
    input wire logic [LANES*VAR_W-1:0] os_offer_var,

    input wire logic                   list_valid,
    input wire logic [            4:0] list_count,
    input wire logic [K_MAX*VAR_W-1:0] list_var,

    input wire logic [            15:0] lfsr,
    input wire logic [       LANES-1:0] a_offer,
    input wire logic                    runs_load,
    input wire logic [LANES*WORD_W-1:0] runs,
    input wire logic                    lists_load,
    input wire logic [LANES*WORD_W-1:0] lists,
    input wire logic                    row_load,
    input wire logic [K_MAX*WORD_W-1:0] row_list,
    input wire logic                    best_load,
    input wire logic [K_MAX*WORD_W-1:0] best_list
);
  // checks that look back a cycle start two edges after reset release, since
  // rst_n may rise on a clock edge and the past sample would predate the reset
  logic reset_settled = 1'b0;
  logic reset_released = 1'b0;
  always @(posedge clk) begin
    reset_released <= rst_n;
    reset_settled  <= reset_released && rst_n;
  end

  localparam int LATENCY = 9;
  localparam int RUN = 4;

  default clocking cb @(posedge clk);
  endclocking

  function automatic logic [15:0] lfsr_step(input logic [15:0] state);
    return {state[14:0], state[15] ^ state[13] ^ state[12] ^ state[10]};
  endfunction

  function automatic logic sorted(input logic [K_MAX*WORD_W-1:0] list);
    sorted = 1'b1;
    for (int entry = 1; entry < K_MAX; entry++) begin
      if (list[entry*WORD_W+:WORD_W] > list[(entry-1)*WORD_W+:WORD_W]) begin
        sorted = 1'b0;
      end
    end
  endfunction

  function automatic logic runs_sorted(input logic [LANES*WORD_W-1:0] words, input int run);
    runs_sorted = 1'b1;
    for (int entry = 0; entry < LANES; entry++) begin
      if (entry % run != 0 && words[entry*WORD_W+:WORD_W] > words[(entry-1)*WORD_W+:WORD_W]) begin
        runs_sorted = 1'b0;
      end
    end
  endfunction

  // offers of forced variables
  logic [LANES-1:0] forced_offer;

  always_comb begin
    forced_offer = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int snapshot = 0; snapshot < SNAPSHOTS; snapshot++) begin
        if (os_offer[lane] && forced_mask[snapshot] &&
            forced_var[snapshot*VAR_W+:VAR_W] == os_offer_var[lane*VAR_W+:VAR_W]) begin
          forced_offer[lane] = 1'b1;
        end
      end
    end
  end

  // entries past the count
  logic tail_clear;

  always_comb begin
    tail_clear = 1'b1;
    for (int entry = 0; entry < K_MAX; entry++) begin
      if (entry >= list_count && list_var[entry*VAR_W+:VAR_W] != '0) begin
        tail_clear = 1'b0;
      end
    end
  end

  // lfsr
  lfsr_not_zero :
  assert property (disable iff (!rst_n) lfsr != '0);

  lfsr_seed_loaded :
  assert property (disable iff (!rst_n || !reset_settled) seed_load |=> lfsr == (($past(
      seed
  ) == '0) ? 16'd1 : $past(
      seed
  )));

  lfsr_steps_per_sweep_row :
  assert property (disable iff (!rst_n || !reset_settled) !seed_load && os_valid && !os_parity |=> lfsr == lfsr_step(
      $past(lfsr)
  ));

  lfsr_holds_between_sweep_rows :
  assert property (disable iff (!rst_n || !reset_settled) !seed_load && !(os_valid && !os_parity) |=> $stable(
      lfsr
  ));

  // filter
  forced_never_offered :
  assert property (disable iff (!rst_n || !reset_settled) os_valid |=> (a_offer & $past(
      forced_offer
  )) == '0);

  // ordering
  stage_runs_sorted :
  assert property (disable iff (!rst_n || !reset_settled) runs_load |=> runs_sorted(runs, RUN));

  stage_lists_sorted :
  assert property (disable iff (!rst_n || !reset_settled) lists_load |=> runs_sorted(lists, K_MAX));

  row_list_sorted :
  assert property (disable iff (!rst_n || !reset_settled) row_load |=> sorted(row_list));

  running_list_sorted :
  assert property (disable iff (!rst_n || !reset_settled) best_load |=> sorted(best_list));

  // list handover
  list_after_last_row :
  assert property (disable iff (!rst_n || !reset_settled) os_valid && os_last_row |-> ##LATENCY list_valid);

  list_only_after_last_row :
  assert property (disable iff (!rst_n || !reset_settled) list_valid |-> $past(
      os_valid && os_last_row, LATENCY
  ));

  list_count_in_range :
  assert property (disable iff (!rst_n || !reset_settled) list_valid |-> list_count <= $past(
      job_k, LATENCY
  ) && list_count <= K_MAX);

  list_tail_clear :
  assert property (disable iff (!rst_n) list_valid |-> tail_clear);

  list_held :
  assert property (disable iff (!rst_n || !reset_settled) !list_valid |-> $stable(
      list_count
  ) && $stable(
      list_var
  ));

endmodule

bind chv_osc chv_osc_sva #(
    .LANES    (LANES),
    .SNAPSHOTS(SNAPSHOTS),
    .VAR_W    (VAR_W),
    .WORD_W   (WORD_W),
    .K_MAX    (K_MAX)
) u_osc_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .seed_load   (seed_load),
    .seed        (seed),
    .job_k       (job_k),
    .forced_mask (forced_mask),
    .forced_var  (forced_var),
    .os_valid    (os_valid),
    .os_parity   (os_parity),
    .os_last_row (os_last_row),
    .os_offer    (os_offer),
    .os_offer_var(os_offer_var),
    .list_valid  (list_valid),
    .list_count  (list_count),
    .list_var    (list_var),
    .lfsr        (lfsr_reg),
    .a_offer     (a_offer_reg),
    .runs_load   (stage_valid_reg[1]),
    .runs        (runs[2]),
    .lists_load  (stage_valid_reg[SORT_LEVELS-1]),
    .lists       (runs[SORT_LEVELS]),
    .row_load    (stage_valid_reg[ROW_STAGES-1]),
    .row_list    (row_list),
    .best_load   (row_valid),
    .best_list   (best_reg)
);

`default_nettype wire
