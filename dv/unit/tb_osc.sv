`include "chv_defs.vh"
`default_nettype none

module tb_osc;

  localparam int N_MAX = `CHV_N_MAX;
  localparam int M_MAX = `CHV_M_MAX;
  localparam int E_MAX = `CHV_E_MAX;
  localparam int LANES = `CHV_LANES;
  localparam int SNAPSHOTS = `CHV_SNAPSHOTS;
  localparam int W_MAX = `CHV_W_MAX;
  localparam int K_MAX = `CHV_K_MAX;
  localparam int K_W = `CHV_K_W;
  localparam int COUNT_W = `CHV_COUNT_W;
  localparam int VAR_W = $clog2(N_MAX);
  localparam int HIST = `CHV_HIST;

  // cycles from the last row in the offer stage to list_valid
  localparam int LIST_LATENCY = 9;

  typedef struct {
    int var_index;
    int count;
    int key;
  } offer_t;

  typedef struct {
    int due;
    int count;
    int vars[$];
  } list_t;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       seed_load = 1'b0;
  logic [    `CHV_LFSR_W-1:0] seed = '0;
  logic [            K_W-1:0] job_k = '0;
  logic [      SNAPSHOTS-1:0] forced_mask = '0;
  logic [SNAPSHOTS*VAR_W-1:0] forced_var = '0;
  logic                       os_valid = 1'b0;
  logic                       os_parity = 1'b0;
  logic                       os_first_row = 1'b0;
  logic                       os_last_row = 1'b0;
  logic [          LANES-1:0] os_offer = '0;
  logic [    LANES*VAR_W-1:0] os_offer_var = '0;
  logic [  LANES*COUNT_W-1:0] os_offer_count = '0;
  logic                       list_valid;
  logic [            K_W-1:0] list_count;
  logic [    K_MAX*VAR_W-1:0] list_var;

  always #5 clk = ~clk;

  chv_osc #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .seed_load     (seed_load),
      .seed          (seed),
      .job_k         (job_k),
      .forced_mask   (forced_mask),
      .forced_var    (forced_var),
      .os_valid      (os_valid),
      .os_parity     (os_parity),
      .os_first_row  (os_first_row),
      .os_last_row   (os_last_row),
      .os_offer      (os_offer),
      .os_offer_var  (os_offer_var),
      .os_offer_count(os_offer_count),
      .list_valid    (list_valid),
      .list_count    (list_count),
      .list_var      (list_var)
  );

  // reference state
  int                       cycle = 0;
  int                       errors = 0;
  int                       lists_checked = 0;
  int                       full_lists = 0;
  int                       short_lists = 0;
  int                       empty_lists = 0;
  int                       forced_drops = 0;
  int                       parity_lists = 0;
  int                       model_lfsr = 1;
  offer_t                   sweep_offers      [$];
  list_t                    expected          [$];
  bit                       used_var          [int];
  logic   [        K_W-1:0] held_count;
  logic   [K_MAX*VAR_W-1:0] held_var;
  bit                       held_known = 0;

  `include "chv_arith.svh"

  function automatic bit ranks_above(offer_t a, offer_t b);
    if (a.count != b.count) return a.count > b.count;
    if (a.key != b.key) return a.key > b.key;
    return a.var_index < b.var_index;
  endfunction

  function automatic bit is_forced(int var_index);
    for (int snapshot = 0; snapshot < SNAPSHOTS; snapshot++) begin
      if (forced_mask[snapshot] && forced_var[snapshot*VAR_W+:VAR_W] == var_index) return 1;
    end
    return 0;
  endfunction

  // plain insertion sort of every offer of the sweep
  task automatic close_sweep();
    offer_t sorted[$];
    list_t  list;
    int     place;

    foreach (sweep_offers[index]) begin
      place = sorted.size();
      while (place > 0 && ranks_above(sweep_offers[index], sorted[place-1])) place--;
      sorted.insert(place, sweep_offers[index]);
    end

    list.due   = cycle + LIST_LATENCY;
    list.count = (sorted.size() < job_k) ? sorted.size() : int'(job_k);
    for (int entry = 0; entry < list.count; entry++) list.vars.push_back(sorted[entry].var_index);
    expected.push_back(list);

    if (sorted.size() == 0) empty_lists++;
    else if (sorted.size() < job_k) short_lists++;
    else full_lists++;
    sweep_offers.delete();
    used_var.delete();
  endtask

  task automatic check_list();
    list_t list;

    if (held_known && !list_valid && (list_count !== held_count || list_var !== held_var)) begin
      $error("cycle %0d: list changed without list_valid", cycle);
      errors++;
    end

    if (expected.size() != 0 && expected[0].due < cycle) begin
      $error("cycle %0d: list due in cycle %0d never came", cycle, expected[0].due);
      errors++;
      void'(expected.pop_front());
    end

    if (list_valid !== 1'b1) begin
      if (list_valid !== 1'b0) begin
        $error("cycle %0d: list_valid is %b", cycle, list_valid);
        errors++;
      end
      return;
    end

    if (expected.size() == 0 || expected[0].due != cycle) begin
      $error("cycle %0d: list_valid without a finished sweep", cycle);
      errors++;
      return;
    end

    list = expected.pop_front();
    lists_checked++;
    if (list_count !== list.count) begin
      $error("cycle %0d: list_count %0d, expected %0d", cycle, list_count, list.count);
      errors++;
    end
    for (int entry = 0; entry < list.count; entry++) begin
      if (list_var[entry*VAR_W+:VAR_W] !== list.vars[entry]) begin
        $error("cycle %0d: entry %0d is variable %0d, expected %0d", cycle, entry,
               list_var[entry*VAR_W+:VAR_W], list.vars[entry]);
        errors++;
      end
    end
    held_known = 1;
    held_count = list_count;
    held_var   = list_var;
  endtask

  task automatic tick();
    @(negedge clk);
    cycle++;
    check_list();
  endtask

  // idle cycle with noise on the data lines
  task automatic idle();
    os_valid       = 1'b0;
    os_parity      = $urandom_range(1);
    os_first_row   = $urandom_range(1);
    os_last_row    = $urandom_range(1);
    os_offer       = {LANES{$urandom()}};
    os_offer_var   = {LANES{$urandom()}};
    os_offer_count = {LANES{$urandom()}};
    seed_load      = 1'b0;
    tick();
  endtask

  task automatic load_seed(int value);
    seed_load  = 1'b1;
    seed       = value;
    model_lfsr = (value == 0) ? 1 : value;
    os_valid   = 1'b0;
    tick();
    seed_load = 1'b0;
  endtask

  function automatic int fresh_var();
    int var_index;
    do var_index = $urandom_range(N_MAX - 1); while (used_var.exists(var_index));
    used_var[var_index] = 1;
    return var_index;
  endfunction

  // one row, offers[lane] < 0 for a lane without an offer; parity-only rows keep the LFSR
  task automatic send_row(bit first, bit last, int offers[LANES], int counts[LANES], bit parity = 0);
    offer_t offer;

    os_valid     = 1'b1;
    os_parity    = parity;
    os_first_row = first;
    os_last_row  = last;
    seed_load    = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      os_offer[lane] = offers[lane] >= 0;
      os_offer_var[lane*VAR_W+:VAR_W] = (offers[lane] >= 0) ? offers[lane] : $urandom();
      os_offer_count[lane*COUNT_W+:COUNT_W] = (offers[lane] >= 0) ? counts[lane] : $urandom();
      if (offers[lane] >= 0) begin
        if (is_forced(offers[lane])) begin
          forced_drops++;
        end else begin
          offer.var_index = offers[lane];
          offer.count     = counts[lane];
          offer.key       = chv_offer_key(model_lfsr, lane);
          sweep_offers.push_back(offer);
        end
      end
    end
    if (!parity) model_lfsr = chv_lfsr_next(model_lfsr);
    if (last && parity) parity_lists++;
    if (last) close_sweep();
    tick();
  endtask

  // random sweep, forced variables drawn from the sweep's own offers
  task automatic random_sweep(int rows, int density, int max_count, int gap_percent, bit parity = 0);
    int offers[LANES];
    int counts[LANES];
    int picked[$];

    forced_mask = '0;
    for (int row = 0; row < rows; row++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        offers[lane] = ($urandom_range(99) < density) ? fresh_var() : -1;
        counts[lane] = $urandom_range(max_count);
        if (offers[lane] >= 0) picked.push_back(offers[lane]);
      end

      // forced set stays fixed for the sweep, so it is chosen before the first row
      if (row == 0) begin
        for (int snapshot = 0; snapshot < SNAPSHOTS; snapshot++) begin
          forced_mask[snapshot] = $urandom_range(2) == 0;
          forced_var[snapshot*VAR_W+:VAR_W] = (picked.size() != 0 && $urandom_range(1)) ?
              picked[$urandom_range(picked.size()-1)] : $urandom_range(N_MAX - 1);
        end
      end

      send_row(row == 0, row == rows - 1, offers, counts, parity);
      while ($urandom_range(99) < gap_percent) idle();
    end
  endtask

  task automatic random_job(int sweeps);
    job_k = $urandom_range(K_MAX, 1);
    load_seed($urandom_range(3) == 0 ? 0 : $urandom_range(16'hFFFF));
    repeat ($urandom_range(3)) idle();
    for (int sweep = 0; sweep < sweeps; sweep++) begin
      bit parity = $urandom_range(3) == 0;
      case ($urandom_range(
          5
      ))
        0: random_sweep($urandom_range(3, 1), 90, HIST, 0, parity);
        1: random_sweep($urandom_range(12, 1), 10, 2, 20, parity);
        2: random_sweep($urandom_range(8, 1), 40, HIST, 0, parity);
        3: random_sweep($urandom_range(6, 1), 0, HIST, 10, parity);
        4: random_sweep($urandom_range(3, 1), 3, HIST, 10, parity);
        default: random_sweep($urandom_range(20, 1), 25, HIST, 30, parity);
      endcase
    end
  endtask

  // Two offers of equal count and key must fall back to the variable index. Row 1 steps
  // the LFSR once, so a seed is searched for which two lanes of rows 0 and 1 get equal keys.
  task automatic key_tie_sweeps();
    int offers[LANES];
    int counts[LANES];
    int tie_seed;
    int lane_a;
    int lane_b;
    bit found;

    found = 0;
    for (tie_seed = 1; tie_seed < 65536 && !found; tie_seed++) begin
      for (lane_a = 0; lane_a < LANES && !found; lane_a++) begin
        for (lane_b = 0; lane_b < LANES && !found; lane_b++) begin
          if (chv_offer_key(tie_seed, lane_a) == chv_offer_key(chv_lfsr_next(tie_seed), lane_b)) found = 1;
        end
      end
    end
    if (!found) begin
      $error("no seed gives equal keys in two rows");
      errors++;
      return;
    end
    tie_seed--;
    lane_a--;
    lane_b--;

    forced_mask = '0;
    for (int order = 0; order < 4; order++) begin
      job_k = (order < 2) ? 1 : 2;
      load_seed(tie_seed);
      foreach (offers[lane]) begin
        offers[lane] = -1;
        counts[lane] = 0;
      end
      offers[lane_a] = (order % 2 == 0) ? 100 : 200;
      counts[lane_a] = 5;
      send_row(1, 0, offers, counts);

      foreach (offers[lane]) offers[lane] = -1;
      offers[lane_b] = (order % 2 == 0) ? 200 : 100;
      counts[lane_b] = 5;
      send_row(0, 1, offers, counts);
      repeat (2) idle();
    end
  endtask

  initial begin
    int seed_value;

    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    process::self().srandom(seed_value);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick();

    key_tie_sweeps();
    for (int job = 0; job < 40; job++) random_job($urandom_range(6, 1));
    repeat (LIST_LATENCY + 2) idle();

    if (expected.size() != 0) begin
      $error("%0d lists never came", expected.size());
      errors++;
    end
    if (full_lists == 0 || short_lists == 0 || empty_lists == 0 || forced_drops == 0 || parity_lists == 0) begin
      $error("stimulus missed a case: full %0d, short %0d, empty %0d, forced %0d, parity-only %0d", full_lists,
             short_lists, empty_lists, forced_drops, parity_lists);
      errors++;
    end

    $display("lists checked %0d (full %0d, short %0d, empty %0d, parity-only %0d), forced offers dropped %0d",
             lists_checked, full_lists, short_lists, empty_lists, parity_lists, forced_drops);
    if (errors == 0 && lists_checked != 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

`default_nettype wire
