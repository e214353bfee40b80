`include "chv_defs.vh"
`default_nettype none

module tb_vnu;

  localparam int N_MAX = `CHV_N_MAX;
  localparam int M_MAX = `CHV_M_MAX;
  localparam int E_MAX = `CHV_E_MAX;
  localparam int LANES = `CHV_LANES;
  localparam int SNAPSHOTS = `CHV_SNAPSHOTS;
  localparam int W_MAX = `CHV_W_MAX;
  localparam int CPW = LANES / 4;
  localparam int DESC_W = $clog2(CPW);
  localparam int VAR_W = $clog2(N_MAX);
  localparam int BROWS = N_MAX / LANES;
  localparam int BROW_W = $clog2(BROWS);
  localparam int CORR_WORDS = N_MAX / 64;
  localparam int CORR_WORD_W = $clog2(CORR_WORDS);
  localparam int PRIOR_W = `CHV_PRIOR_W;
  localparam int MSG_W = `CHV_MSG_W;
  localparam int Q_W = `CHV_Q_W;
  localparam int COUNT_W = `CHV_COUNT_W;
  localparam int MSG_MAX = `CHV_MSG_MAX;
  localparam int POST_MAX = `CHV_POST_MAX;
  localparam int MAX_WEIGHT = `CHV_MAX_WEIGHT;
  localparam int HIST = `CHV_HIST;
  localparam int JOBS = 60;
  localparam int WATCHDOG = 400000;
  localparam int STUCK_LIMIT = 50;
  localparam int DIRECTED_JOBS = 2;
  localparam int PATTERNS = 7;

  typedef struct {
    int descs;
    int slots;
    int weight[CPW];
    int start[CPW];
    int desc_of[LANES];
    int var_index[LANES];
    bit first[LANES];
    bit last[LANES];
    bit synd[CPW];
  } row_t;

  typedef struct {
    int min1n[CPW];
    int min2n[CPW];
    int pos[CPW];
    bit sign[LANES];
  } state_t;

  // a row in a pipeline stage, with everything expected of it
  typedef struct {
    bit valid;
    bit drain;
    int row;
    bit parity;
    bit zero_r;
    bit first;
    bit last;
    int sweep;
    bit force_en;
    int hold;
    int force_var;
    logic [PRIOR_W-1:0] force_raw;
    int r_old[LANES];
    int msg[LANES];
    int q[LANES];
    int r_new[LANES];
    int post_new[LANES];
    bit hd_new[LANES];
    bit prev_hd[LANES];
    bit late[LANES];
    bit unsat[CPW];
    bit offer[LANES];
    int count[LANES];
  } flight_t;

  logic                     clk = 1'b0;
  logic                     rst_n = 1'b0;
  logic [              3:0] job_window = '0;
  logic                     pipe_adv_front = 1'b0;
  logic                     pipe_adv_back = 1'b0;
  wire                      rd_stall;
  logic                     de_valid = 1'b0;
  logic [  LANES*VAR_W-1:0] de_lane_var = '0;
  logic [        LANES-1:0] de_lane_valid = '0;
  logic [        LANES-1:0] de_lane_first = '0;
  logic [        LANES-1:0] de_lane_last = '0;
  logic [ LANES*DESC_W-1:0] de_lane_desc = '0;
  logic                     rd_valid = 1'b0;
  logic                     rd_parity = 1'b0;
  logic [  LANES*MSG_W-1:0] rd_r_old = '0;
  logic                     rd_force_en = 1'b0;
  logic [        VAR_W-1:0] force_var = '0;
  logic [      PRIOR_W-1:0] force_prior = '0;
  logic                     sc_valid = 1'b0;
  wire  [    LANES*Q_W-1:0] sc_q;
  logic                     wb_valid = 1'b0;
  logic                     wb_parity = 1'b0;
  logic [  LANES*MSG_W-1:0] wb_r_new = '0;
  logic                     pa_valid = 1'b0;
  wire  [        LANES-1:0] pa_hd_new;
  wire  [        LANES-1:0] pa_prev_hd;
  wire  [        LANES-1:0] pa_late;
  logic                     os_valid = 1'b0;
  logic [          CPW-1:0] os_check_unsat = '0;
  wire  [        LANES-1:0] os_offer;
  wire  [  LANES*VAR_W-1:0] os_offer_var;
  wire  [LANES*COUNT_W-1:0] os_offer_count;
  logic [LANES*PRIOR_W-1:0] prior_rd_data = '0;
  logic                     init_wr_en = 1'b0;
  logic [       BROW_W-1:0] init_wr_row = '0;
  logic                     copy_last = 1'b0;
  logic                     copy_best_post = 1'b0;
  logic                     copy_best_last = 1'b0;
  logic [  CORR_WORD_W-1:0] corr_word_addr = '0;
  wire  [             63:0] corr_word;

  always #5 clk = ~clk;

  chv_vnu #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_window    (job_window),
      .pipe_adv_front(pipe_adv_front),
      .pipe_adv_back (pipe_adv_back),
      .rd_stall      (rd_stall),
      .de_valid      (de_valid),
      .de_lane_var   (de_lane_var),
      .de_lane_valid (de_lane_valid),
      .de_lane_first (de_lane_first),
      .de_lane_last  (de_lane_last),
      .de_lane_desc  (de_lane_desc),
      .rd_valid      (rd_valid),
      .rd_parity     (rd_parity),
      .rd_r_old      (rd_r_old),
      .rd_restore    (1'b0),
      .rd_snap_post  ('0),
      .rd_force_en   (rd_force_en),
      .force_var     (force_var),
      .force_prior   (force_prior),
      .sc_valid      (sc_valid),
      .sc_q          (sc_q),
      .wb_valid      (wb_valid),
      .wb_parity     (wb_parity),
      .wb_r_new      (wb_r_new),
      .wb_post_old   (),
      .pa_valid      (pa_valid),
      .pa_hd_new     (pa_hd_new),
      .pa_prev_hd    (pa_prev_hd),
      .pa_late       (pa_late),
      .os_valid      (os_valid),
      .os_check_unsat(os_check_unsat),
      .os_offer      (os_offer),
      .os_offer_var  (os_offer_var),
      .os_offer_count(os_offer_count),
      .prior_rd_data (prior_rd_data),
      .init_wr_en    (init_wr_en),
      .init_wr_row   (init_wr_row),
      .copy_last     (copy_last),
      .copy_best_post(copy_best_post),
      .copy_best_last(copy_best_last),
      .corr_word_addr(corr_word_addr),
      .corr_word     (corr_word)
  );

  // table and sequential reference, in row order
  row_t               rows                [];
  state_t             check_state         [];
  int                 rows_used;
  int                 vars_used;
  int                 norm_code;
  int                 window;
  int                 post                [N_MAX];
  bit                 prev_hd             [N_MAX];
  bit                 touch               [N_MAX];
  bit      [HIST-1:0] history             [N_MAX];

  // state as the unit holds it at each clock edge
  bit                 pending             [N_MAX];
  int                 held_post           [N_MAX];
  bit                 post_known          [N_MAX];
  bit                 last_hd             [N_MAX];
  bit                 last_known          [N_MAX];
  bit                 best_hd             [N_MAX];
  bit                 best_known          [N_MAX];

  // run controller
  flight_t            issue               [$    ];
  flight_t            de;
  flight_t            rd;
  flight_t            sc;
  flight_t            wb;
  flight_t            pa;
  flight_t            os;
  int                 decide_at           [int];
  int                 drop_sweep = -1;
  int                 sweep_count = 0;
  int                 gap_percent;
  int                 hold_percent;
  int                 copy_percent;
  int                 stuck = 0;
  bit                 trace = 0;
  int                 hold_plan           [int];

  // statistics
  int                 cycle = 0;
  int                 errors = 0;
  int                 rows_checked = 0;
  int                 parity_rows = 0;
  int                 stalls = 0;
  int                 bypass_reads = 0;
  int                 holds = 0;
  int                 drops = 0;
  int                 late_flips = 0;
  int                 offers = 0;
  int                 parity_offers = 0;
  int                 copies              [3    ] = '{0, 0, 0};
  int                 boundary_copies = 0;
  int                 corr_bits = 0;
  int                 init_rows = 0;
  int                 low_priors = 0;
  int                 small_tables = 0;
  int                 forced_up = 0;
  int                 forced_down = 0;
  int                 forced_low = 0;

  // forwards by what the RD row met before it advanced: nothing, a stall, a hold, a stall and
  // then a hold, a hold and then a stall, a forward before WB moved on, and h at a last occurrence
  string              pattern_names       [PATTERNS] = '{
      "at once",
      "after a stall",
      "through a hold",
      "stall then hold",
      "hold then stall",
      "two write-back rows",
      "h at a last occurrence"
  };
  int                 forward_patterns    [PATTERNS] = '{default: 0};
  int                 rd_wait = 0;
  bit                 rd_forward_early = 0;

  `include "chv_arith.svh"

  function automatic int noise_message();
    return $urandom_range(2 * MSG_MAX) - MSG_MAX;
  endfunction

  function automatic flight_t bubble();
    flight_t empty;
    empty.valid  = 0;
    empty.drain  = 0;
    empty.row    = 0;
    empty.parity = 0;
    empty.zero_r = 0;
    empty.first  = 0;
    empty.last   = 0;
    empty.sweep  = -1;
    empty.force_en = 0;
    empty.hold = 0;
    empty.force_var = 0;
    empty.force_raw = '0;
    return empty;
  endfunction

  // random table with occurrence flags in table order
  task automatic build_table(int row_count, int var_count, int idle_percent);
    int banks[LANES];
    int used;
    int limit;
    int choices;

    rows = new[row_count];
    random_check_state(row_count);
    rows_used = row_count;
    vars_used = var_count;
    for (int row = 0; row < row_count; row++) begin
      rows[row].descs = ($urandom_range(99) < idle_percent) ? 0 : $urandom_range(CPW, 1);
      used = 0;
      for (int d = 0; d < CPW; d++) begin
        rows[row].weight[d] = 0;
        rows[row].start[d]  = used;
        rows[row].synd[d]   = $urandom_range(1);
        if (d < rows[row].descs) begin
          limit = LANES - used - (rows[row].descs - d - 1);
          if (limit > MAX_WEIGHT) limit = MAX_WEIGHT;
          rows[row].weight[d] = ($urandom_range(1)) ? $urandom_range(limit, 1) : limit;
          for (int j = 0; j < rows[row].weight[d]; j++) rows[row].desc_of[used+j] = d;
          used += rows[row].weight[d];
        end
      end
      rows[row].slots = used;

      // every bank has a variable below var_count, because var_count is at least LANES
      foreach (banks[lane]) banks[lane] = lane;
      banks.shuffle();
      for (int lane = 0; lane < LANES; lane++) begin
        choices = (var_count - banks[lane] + LANES - 1) / LANES;
        rows[row].var_index[lane] = banks[lane] + LANES * $urandom_range(choices - 1);
        if (lane >= used) rows[row].desc_of[lane] = 0;
      end
    end
    mark_occurrences(row_count);
  endtask

  task automatic random_check_state(int row_count);
    check_state = new[row_count];
    foreach (check_state[row]) begin
      for (int d = 0; d < CPW; d++) begin
        check_state[row].min1n[d] = $urandom_range(MSG_MAX);
        check_state[row].min2n[d] = $urandom_range(MSG_MAX);
        check_state[row].pos[d]   = $urandom_range(MAX_WEIGHT - 1);
      end
      for (int lane = 0; lane < LANES; lane++) check_state[row].sign[lane] = $urandom_range(1);
    end
  endtask

  // occurrence flags in table order
  task automatic mark_occurrences(int row_count);
    int seen_first[int];
    int seen_last[int];

    for (int row = 0; row < row_count; row++) begin
      for (int lane = 0; lane < rows[row].slots; lane++) begin
        rows[row].first[lane] = !seen_first.exists(rows[row].var_index[lane]);
        seen_first[rows[row].var_index[lane]] = 1;
      end
    end
    for (int row = row_count - 1; row >= 0; row--) begin
      for (int lane = 0; lane < rows[row].slots; lane++) begin
        rows[row].last[lane] = !seen_last.exists(rows[row].var_index[lane]);
        seen_last[rows[row].var_index[lane]] = 1;
      end
    end
  endtask

  task automatic queue_sweep(bit zero_r, bit follows, bit parity);
    flight_t entry;
    int      row_index;

    entry = bubble();

    // a forced trial sweep names a variable of the table, or now and then one outside it
    if (!parity && $urandom_range(2) == 0) begin
      row_index = $urandom_range(rows_used - 1);
      entry.force_en  = 1;
      entry.force_var = (rows[row_index].slots == 0 || $urandom_range(7) == 0) ?
          $urandom_range(N_MAX - 1) : rows[row_index].var_index[$urandom_range(rows[row_index].slots - 1)];
      entry.force_raw = ($urandom_range(7) == 0) ? 6'h20 : $urandom();
    end
    for (int row = 0; row < rows_used; row++) begin
      entry.valid  = 1;
      entry.row    = row;
      entry.parity = parity;
      entry.zero_r = zero_r;
      entry.first  = follows && row == 0;
      entry.last   = row == rows_used - 1;
      entry.sweep  = sweep_count;
      entry.hold   = hold_plan.exists(row) ? hold_plan[row] : 0;
      issue.push_back(entry);
      while ($urandom_range(99) < gap_percent) issue.push_back(bubble());
    end
    sweep_count++;
  endtask

  task automatic queue_drain();
    flight_t entry;
    entry = bubble();
    entry.drain = 1;
    issue.push_back(entry);
  endtask

  // whole row in table order, as the check unit and the syndrome unit would see it
  task automatic compute_row(ref flight_t entry);
    row_t row;
    int   lane;
    int   v;
    int   q         [LANES];
    bit   hd_old    [LANES];
    int   magnitude;
    int   min1;
    int   min2;
    int   position;
    bit   sign_all;
    int   min1n;
    int   min2n;
    bit   flip;

    row = rows[entry.row];
    for (int slot = 0; slot < LANES; slot++) begin
      entry.r_old[slot] = noise_message();
      entry.r_new[slot] = noise_message();
      entry.offer[slot] = 0;
      entry.count[slot] = 0;
      entry.late[slot]  = 0;
    end
    for (int d = 0; d < CPW; d++) entry.unsat[d] = $urandom_range(1);

    for (int slot = 0; slot < row.slots; slot++) begin
      v = row.var_index[slot];
      entry.prev_hd[slot] = prev_hd[v];
    end

    // exact parity of each check from the previous hard decisions
    for (int d = 0; d < row.descs; d++) begin
      entry.unsat[d] = row.synd[d];
      for (int j = 0; j < row.weight[d]; j++) entry.unsat[d] ^= entry.prev_hd[row.start[d]+j];
    end
    if (entry.parity) begin
      update_touch(entry);
      return;
    end

    for (int d = 0; d < row.descs; d++) begin
      min1 = MSG_MAX + 1;
      min2 = MSG_MAX;
      position = 0;
      sign_all = row.synd[d];
      for (int j = 0; j < row.weight[d]; j++) begin
        lane = row.start[d] + j;
        v = row.var_index[lane];
        entry.r_old[lane] = 0;
        if (!entry.zero_r) begin
          entry.r_old[lane] = (j == check_state[entry.row].pos[d]) ?
              check_state[entry.row].min2n[d] : check_state[entry.row].min1n[d];
          if (check_state[entry.row].sign[lane]) entry.r_old[lane] = -entry.r_old[lane];
        end
        hd_old[lane] = post[v] < 0;
        q[lane] = post[v] - entry.r_old[lane];
        if (entry.force_en && row.first[lane] && v == entry.force_var) begin
          q[lane] = chv_sat8(post[v] + ((post[v] < 0) ? MSG_MAX : -MSG_MAX) - chv_prior_value(entry.force_raw)) -
              entry.r_old[lane];
          if (entry.force_raw == 6'h20) forced_low++;
          else if (post[v] < 0 && entry.force_raw != 0) forced_up++;
          else if (entry.force_raw != 0) forced_down++;
        end
        entry.q[lane] = q[lane];
        entry.msg[lane] = chv_sat6(q[lane]);
        magnitude = (entry.msg[lane] < 0) ? -entry.msg[lane] : entry.msg[lane];
        sign_all ^= entry.msg[lane] < 0;
        if (magnitude < min1) begin
          min1 = magnitude;
          position = j;
        end
      end
      for (int j = 0; j < row.weight[d]; j++) begin
        lane = row.start[d] + j;
        magnitude = (entry.msg[lane] < 0) ? -entry.msg[lane] : entry.msg[lane];
        if (j != position && magnitude < min2) min2 = magnitude;
      end

      min1n = chv_normalize(norm_code, min1);
      min2n = chv_normalize(norm_code, min2);
      check_state[entry.row].min1n[d] = min1n;
      check_state[entry.row].min2n[d] = min2n;
      check_state[entry.row].pos[d] = position;
      for (int j = 0; j < row.weight[d]; j++) begin
        lane = row.start[d] + j;
        v = row.var_index[lane];
        check_state[entry.row].sign[lane] = sign_all ^ (entry.msg[lane] < 0);
        entry.r_new[lane] = (j == position) ? min2n : min1n;
        if (check_state[entry.row].sign[lane]) entry.r_new[lane] = -entry.r_new[lane];
        entry.post_new[lane] = chv_sat8(q[lane] + entry.r_new[lane]);
        entry.hd_new[lane]   = entry.post_new[lane] < 0;
        post[v] = entry.post_new[lane];
      end
    end

    for (int slot = 0; slot < row.slots; slot++) begin
      entry.late[slot] = !row.first[slot] && entry.hd_new[slot] != hd_old[slot];
      if (entry.late[slot]) late_flips++;
    end
    update_touch(entry);

    // history and previous hard decision at last occurrences, after the offer
    for (int slot = 0; slot < row.slots; slot++) begin
      v = row.var_index[slot];
      if (row.last[slot]) begin
        flip = entry.hd_new[slot] ^ prev_hd[v];
        history[v] = {history[v][HIST-2:0], flip};
        prev_hd[v] = entry.hd_new[slot];
      end
    end
  endtask

  // touch bits and offers, in sweeps and in parity-only rows
  task automatic update_touch(ref flight_t entry);
    row_t row;
    int   v;

    row = rows[entry.row];
    for (int slot = 0; slot < row.slots; slot++) begin
      v = row.var_index[slot];
      touch[v] = (row.first[slot] ? 1'b0 : touch[v]) | entry.unsat[row.desc_of[slot]];
      if (row.last[slot]) begin
        entry.offer[slot] = touch[v];
        entry.count[slot] = chv_window_count(history[v], window);
        if (touch[v]) begin
          offers++;
          if (entry.parity) parity_offers++;
        end
      end
    end
  endtask

  function automatic bit written_now(int var_index, bit writing);
    if (!writing) return 0;
    for (int lane = 0; lane < rows[wb.row].slots; lane++) begin
      if (rows[wb.row].var_index[lane] == var_index) return 1;
    end
    return 0;
  endfunction

  function automatic bit forwards_hd();
    for (int lane = 0; lane < rows[wb.row].slots; lane++) begin
      if (!rows[wb.row].last[lane]) continue;
      for (int slot = 0; slot < rows[rd.row].slots; slot++) begin
        if (rows[rd.row].var_index[slot] == rows[wb.row].var_index[lane]) return 1;
      end
    end
    return 0;
  endfunction

  // what the RD row has met so far, as an index of pattern_names
  function automatic int next_wait(int wait_index, bit held);
    case (wait_index)
      0: return held ? 2 : 1;
      1: return held ? 3 : 1;
      2: return held ? 2 : 4;
      default: return wait_index;
    endcase
  endfunction

  function automatic bit expected_stall(bit writing, output bit bypass);
    bit stall = 0;
    bypass = 0;
    if (!rd.valid || rd.parity) return 0;
    for (int lane = 0; lane < rows[rd.row].slots; lane++) begin
      if (pending[rows[rd.row].var_index[lane]]) begin
        if (written_now(rows[rd.row].var_index[lane], writing)) bypass = 1;
        else stall = 1;
      end
    end
    return stall;
  endfunction

  task automatic drive();
    int var_index;

    de_valid      = de.valid;
    de_lane_valid = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (de.valid && lane < rows[de.row].slots) begin
        de_lane_valid[lane] = 1'b1;
        de_lane_var[lane*VAR_W+:VAR_W] = rows[de.row].var_index[lane];
        de_lane_first[lane] = rows[de.row].first[lane];
        de_lane_last[lane] = rows[de.row].last[lane];
        de_lane_desc[lane*DESC_W+:DESC_W] = rows[de.row].desc_of[lane];
      end else begin
        // inactive lanes often name a variable that is in flight
        var_index = $urandom_range(1) ? $urandom_range(vars_used - 1) : $urandom_range(N_MAX - 1);
        de_lane_var[lane*VAR_W+:VAR_W] = var_index;
        de_lane_first[lane] = $urandom_range(1);
        de_lane_last[lane] = $urandom_range(1);
        de_lane_desc[lane*DESC_W+:DESC_W] = $urandom();
      end
    end

    rd_valid  = rd.valid;
    rd_parity = rd.valid ? rd.parity : $urandom_range(1);
    for (int lane = 0; lane < LANES; lane++) begin
      rd_r_old[lane*MSG_W+:MSG_W] = rd.valid ? rd.r_old[lane] : noise_message();
    end
    rd_force_en = rd.valid ? rd.force_en : $urandom_range(1);
    force_var   = (rd.valid && rd.force_en) ? rd.force_var : $urandom();
    force_prior = (rd.valid && rd.force_en) ? rd.force_raw : $urandom();

    sc_valid  = sc.valid;
    wb_valid  = wb.valid;
    wb_parity = wb.valid ? wb.parity : $urandom_range(1);
    for (int lane = 0; lane < LANES; lane++) begin
      wb_r_new[lane*MSG_W+:MSG_W] = wb.valid ? wb.r_new[lane] : noise_message();
    end

    pa_valid = pa.valid;
    os_valid = os.valid;
    for (int d = 0; d < CPW; d++) os_check_unsat[d] = os.valid ? os.unsat[d] : $urandom_range(1);

    corr_word_addr = $urandom();
  endtask

  task automatic report(string signal, flight_t entry, int lane, int got, int expected);
    $display("ERROR cycle %0d: %s row %0d sweep %0d lane %0d is %0d, expected %0d", cycle, signal,
             entry.row, entry.sweep, lane, got, expected);
    errors++;
  endtask

  task automatic check_outputs();
    int v;

    if (sc.valid && !sc.parity) begin
      for (int lane = 0; lane < rows[sc.row].slots; lane++) begin
        if (sc_q[lane*Q_W+:Q_W] !== Q_W'(sc.q[lane]))
          report("sc_q", sc, lane, int'($signed(sc_q[lane*Q_W+:Q_W])), sc.q[lane]);
      end
    end

    if (pa.valid) begin
      for (int lane = 0; lane < rows[pa.row].slots; lane++) begin
        if (pa_prev_hd[lane] !== pa.prev_hd[lane])
          report("pa_prev_hd", pa, lane, pa_prev_hd[lane], pa.prev_hd[lane]);
        if (pa.parity) continue;
        if (pa_hd_new[lane] !== pa.hd_new[lane])
          report("pa_hd_new", pa, lane, pa_hd_new[lane], pa.hd_new[lane]);
        if (pa_late[lane] !== pa.late[lane])
          report("pa_late", pa, lane, pa_late[lane], pa.late[lane]);
      end
    end

    if (os.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (os_offer[lane] !== os.offer[lane]) begin
          report("os_offer", os, lane, os_offer[lane], os.offer[lane]);
        end else if (os.offer[lane]) begin
          if (os_offer_var[lane*VAR_W+:VAR_W] !== VAR_W'(rows[os.row].var_index[lane]))
            report("os_offer_var", os, lane, os_offer_var[lane*VAR_W+:VAR_W],
                   rows[os.row].var_index[lane]);
          if (os_offer_count[lane*COUNT_W+:COUNT_W] !== COUNT_W'(os.count[lane]))
            report("os_offer_count", os, lane, os_offer_count[lane*COUNT_W+:COUNT_W],
                   os.count[lane]);
        end
      end
    end

    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      v = corr_word_addr * 64 + bit_index;
      if (!best_known[v]) continue;
      corr_bits++;
      if (corr_word[bit_index] !== best_hd[v]) begin
        $display("ERROR cycle %0d: corr_word bit of variable %0d is %b, expected %b", cycle, v,
                 corr_word[bit_index], best_hd[v]);
        errors++;
      end
    end
  endtask

  function automatic bit pipeline_busy();
    return rd.valid || sc.valid || wb.valid || pa.valid || os.valid;
  endfunction

  function automatic flight_t next_issue();
    if (issue.size() != 0 && issue[0].drain) begin
      if (pipeline_busy()) return bubble();
      void'(issue.pop_front());
    end
    if (issue.size() == 0) return bubble();
    return issue.pop_front();
  endfunction

  // copies take the state before the edge
  task automatic apply_copies();
    bit old_last[N_MAX];
    bit old_last_known[N_MAX];

    if (copy_best_last) begin
      old_last = last_hd;
      old_last_known = last_known;
    end
    if (copy_last) begin
      copies[0]++;
      foreach (last_hd[v]) begin
        last_hd[v] = held_post[v] < 0;
        last_known[v] = post_known[v];
      end
    end
    if (copy_best_post) begin
      copies[1]++;
      foreach (best_hd[v]) begin
        best_hd[v] = held_post[v] < 0;
        best_known[v] = post_known[v];
      end
    end
    if (copy_best_last) begin
      copies[2]++;
      best_hd = old_last;
      best_known = old_last_known;
    end
  endtask

  task automatic pick_copies(bit boundary);
    int choice;

    copy_last = 1'b0;
    copy_best_post = 1'b0;
    copy_best_last = 1'b0;
    if (!boundary && $urandom_range(99) >= copy_percent) return;
    if (boundary) boundary_copies++;
    choice = $urandom_range(5);
    copy_last = choice != 1;
    copy_best_post = choice == 1 || choice == 2;
    copy_best_last = choice == 3 || choice == 4;
  endtask

  task automatic step();
    bit hold;
    bit writing;
    bit expected;
    bit bypass;
    bit dropping;
    bit boundary;
    bit forward;

    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR cycle %0d: watchdog, the test did not finish", cycle);
      $fatal(1, "watchdog");
    end

    // stage control of the run controller
    boundary = 0;
    foreach (decide_at[sweep]) if (decide_at[sweep] == cycle) boundary = 1;
    dropping = drop_sweep >= 0 && decide_at.exists(drop_sweep) && decide_at[drop_sweep] == cycle;
    hold = wb.valid && wb.first &&
        !(decide_at.exists(wb.sweep - 1) && decide_at[wb.sweep-1] <= cycle);
    if (wb.valid && !hold && $urandom_range(99) < hold_percent) hold = 1;
    if (wb.valid && wb.hold > 0) begin
      hold = 1;
      wb.hold--;
    end
    if (dropping) hold = 1;
    if (hold) holds++;
    writing = wb.valid && !hold && !wb.parity;

    drive();
    init_wr_en = 1'b0;
    prior_rd_data = {LANES{$urandom()}};
    pick_copies(boundary);
    pipe_adv_back  = !hold;
    pipe_adv_front = 1'b0;
    #1;

    expected = expected_stall(writing, bypass);
    if (rd_stall !== expected) begin
      $display("ERROR cycle %0d: rd_stall is %b, expected %b (row %0d sweep %0d%s)", cycle,
               rd_stall, expected, rd.row, rd.sweep, writing ? ", write back writing" : "");
      errors++;
    end
    pipe_adv_front = !hold && rd_stall === 1'b0;
    #1;

    if (rd.valid && !rd.parity && rd_stall === 1'b1) stalls++;
    if (rd.valid && pipe_adv_front && bypass) bypass_reads++;

    // forward patterns, with a held WB row counted as if it wrote
    void'(expected_stall(wb.valid && !wb.parity, forward));
    if (rd.valid && !rd.parity) begin
      if (pipe_adv_front && forward) begin
        forward_patterns[rd_wait]++;
        if (rd_forward_early) forward_patterns[5]++;
        if (forwards_hd()) forward_patterns[6]++;
      end else if (!pipe_adv_front) begin
        rd_wait = next_wait(rd_wait, hold);
        if (forward && !hold) rd_forward_early = 1;
      end
    end
    if (rd.valid && !pipe_adv_front && !hold) stuck++;
    else stuck = 0;
    if (stuck > STUCK_LIMIT) begin
      $display("ERROR cycle %0d: row %0d sweep %0d stalled in RD for %0d cycles", cycle, rd.row,
               rd.sweep, stuck);
      $fatal(1, "stuck stall");
    end
    if (trace) begin
      $display(
          "cycle %0d: de %0d/%0d rd %0d/%0d sc %0d/%0d wb %0d/%0d pa %0d os %0d hold %b stall %b copies %b%b%b",
          cycle, de.valid, de.row, rd.valid, rd.row, sc.valid, sc.row, wb.valid, wb.row, pa.valid,
          os.valid, hold, rd_stall, copy_last, copy_best_post, copy_best_last);
    end
    check_outputs();

    // clock edge
    apply_copies();
    if (writing) begin
      for (int lane = 0; lane < rows[wb.row].slots; lane++) begin
        pending[rows[wb.row].var_index[lane]]   = 0;
        held_post[rows[wb.row].var_index[lane]] = wb.post_new[lane];
      end
    end
    if (pa.valid && pa.last) decide_at[pa.sweep] = cycle + 1;
    os = pa;
    pa = pipe_adv_back ? wb : bubble();
    if (pipe_adv_back) begin
      wb = sc;
      sc = pipe_adv_front ? rd : bubble();
    end
    if (pipe_adv_front) begin
      if (rd.valid && !rd.parity) begin
        for (int lane = 0; lane < rows[rd.row].slots; lane++)
        pending[rows[rd.row].var_index[lane]] = 1;
      end
      rd = de;
      rd_wait = 0;
      rd_forward_early = 0;
      if (rd.valid) begin
        compute_row(rd);
        rows_checked++;
        if (rd.parity) parity_rows++;
      end
      de = next_issue();
    end
    if (dropping) begin
      de = bubble();
      rd = bubble();
      sc = bubble();
      wb = bubble();
      issue.delete();
      drop_sweep = -1;
      drops++;
    end
  endtask

  task automatic run_until_idle();
    while (issue.size() != 0 || de.valid || pipeline_busy()) step();
    step();
  endtask

  // priors of the job, one bank row per write with random gaps
  task automatic initialize(int var_count);
    logic [PRIOR_W-1:0] raw;
    int value;

    for (int row = 0; row < (var_count + LANES - 1) / LANES; row++) begin
      while ($urandom_range(3) == 0) step();
      @(negedge clk);
      cycle++;
      drive();
      pick_copies(0);
      pipe_adv_back  = 1'b1;
      pipe_adv_front = 1'b1;
      init_wr_en     = 1'b1;
      init_wr_row    = row;
      for (int lane = 0; lane < LANES; lane++) begin
        raw = ($urandom_range(15) == 0) ? 6'h20 : $urandom();
        prior_rd_data[lane*PRIOR_W+:PRIOR_W] = raw;
        value = chv_prior_value(raw);
        if (raw == 6'h20) low_priors++;
        post[row*LANES+lane]    = value;
        prev_hd[row*LANES+lane] = value < 0;
        touch[row*LANES+lane]   = 0;
        history[row*LANES+lane] = '0;
      end
      #2;
      if (rd_stall !== 1'b0) begin
        $display("ERROR cycle %0d: rd_stall is %b with the pipeline empty", cycle, rd_stall);
        errors++;
      end
      check_outputs();
      apply_copies();
      for (int lane = 0; lane < LANES; lane++) begin
        pending[row*LANES+lane]    = 0;
        held_post[row*LANES+lane]  = post[row*LANES+lane];
        post_known[row*LANES+lane] = 1;
      end
      init_rows++;
    end
  endtask

  task automatic run_job(int job);
    int row_count;
    int var_count;
    int sweeps;
    int ending;

    // settings change between jobs with the pipeline empty
    norm_code  = $urandom_range(3);
    window     = ($urandom_range(4) == 0) ? $urandom_range(15) : $urandom_range(HIST, 1);
    job_window = window;

    case ($urandom_range(
        9
    ))
      0, 1:    row_count = 1;
      2:       row_count = 2;
      3:       row_count = 3;
      4, 5, 6: row_count = $urandom_range(12, 4);
      7, 8:    row_count = $urandom_range(30, 13);
      default: row_count = $urandom_range(W_MAX, W_MAX - 8);
    endcase
    if (row_count <= 2) small_tables++;
    var_count = $urandom_range(3 * LANES, LANES);
    if ($urandom_range(5) == 0) var_count = $urandom_range(N_MAX, LANES);
    build_table(row_count, var_count, $urandom_range(3) == 0 ? 20 : 3);
    if (trace)
      $display(
          "job %0d: rows %0d, variables %0d, norm %0d, window %0d",
          job,
          row_count,
          var_count,
          norm_code,
          window
      );

    gap_percent  = ($urandom_range(2) == 0) ? 0 : $urandom_range(30);
    hold_percent = ($urandom_range(3) == 0) ? 5 : 0;
    copy_percent = ($urandom_range(1) == 0) ? 0 : 3;
    initialize(var_count);
    repeat ($urandom_range(2)) step();

    sweeps = (row_count > 64) ? $urandom_range(2, 1) : $urandom_range(8, 1);
    for (int sweep = 0; sweep < sweeps; sweep++) queue_sweep(sweep == 0, sweep != 0, 0);

    // parity pass with sweeps after it, or a next sweep dropped at the decision
    ending = $urandom_range(3);
    if (ending == 1) begin
      queue_drain();
      queue_sweep(0, 0, 1);
      if ($urandom_range(1)) begin
        queue_drain();
        queue_sweep(0, 0, 0);
        queue_sweep(0, 1, 0);
      end
    end else if (ending >= 2) begin
      drop_sweep = sweep_count - 1;
      queue_sweep(0, 1, 0);
    end
    run_until_idle();
    drop_sweep = -1;
    decide_at.delete();
  endtask

  function automatic int var_at(int bank, int bank_row);
    return bank + LANES * bank_row;
  endfunction

  // one check of the given variables
  task automatic set_row(int row, int count, int first_var, int second_var, int third_var);
    int chosen[3];

    chosen = '{first_var, second_var, third_var};
    rows[row].descs = 1;
    rows[row].slots = count;
    for (int d = 0; d < CPW; d++) begin
      rows[row].weight[d] = (d == 0) ? count : 0;
      rows[row].start[d]  = 0;
      rows[row].synd[d]   = $urandom_range(1);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      rows[row].desc_of[lane]   = 0;
      rows[row].var_index[lane] = (lane < count) ? chosen[lane] : 0;
    end
  endtask

  // Rows in which every forward pattern appears. Row 1 reads a variable of row 0 directly behind
  // it, row 3 one of row 1 with a row between, and row 6 one of row 4 and one of row 5, while row
  // 5 holds another variable of that bank. Row 0 of the next sweep reads the variable whose last
  // occurrence is in row 6. Each forwarded variable changes lane between its rows.
  task automatic run_directed_job();
    norm_code  = $urandom_range(3);
    window     = HIST;
    job_window = window;

    rows = new[8];
    set_row(0, 3, var_at(0, 0), var_at(1, 0), var_at(5, 0));
    set_row(1, 2, var_at(2, 0), var_at(0, 0), 0);
    set_row(2, 1, var_at(3, 1), 0, 0);
    set_row(3, 2, var_at(4, 1), var_at(2, 0), 0);
    set_row(4, 1, var_at(5, 0), 0, 0);
    set_row(5, 2, var_at(5, 1), var_at(6, 0), 0);
    set_row(6, 2, var_at(6, 0), var_at(5, 0), 0);
    set_row(7, 2, var_at(7, 0), var_at(0, 1), 0);
    rows_used = 8;
    vars_used = 2 * LANES;
    random_check_state(rows_used);
    mark_occurrences(rows_used);

    gap_percent  = 0;
    hold_percent = 0;
    copy_percent = 0;
    initialize(vars_used);

    // the decision holds row 0 of every later sweep for a cycle, while row 1 waits behind it
    queue_sweep(1, 0, 0);
    hold_plan[1] = 2;
    queue_sweep(0, 1, 0);
    hold_plan.delete();
    hold_plan[4] = 2;
    queue_sweep(0, 1, 0);
    hold_plan.delete();
    gap_percent = 30;
    queue_sweep(0, 1, 0);
    queue_sweep(0, 1, 0);
    run_until_idle();
    decide_at.delete();
  endtask

  initial begin
    int seed_value;

    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    trace = $test$plusargs("TRACE");
    process::self().srandom(seed_value);
    de = bubble();
    rd = bubble();
    sc = bubble();
    wb = bubble();
    pa = bubble();
    os = bubble();
    vars_used = N_MAX;
    rows_used = 1;
    build_table(1, LANES, 0);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step();

    for (int job = 0; job < JOBS; job++) run_job(job);
    repeat (4) step();

    forward_patterns = '{default: 0};
    for (int job = 0; job < DIRECTED_JOBS; job++) run_directed_job();
    repeat (4) step();
    for (int pattern = 0; pattern < PATTERNS; pattern++) begin
      if (forward_patterns[pattern] == 0) begin
        $display("ERROR directed rows gave no forward %s", pattern_names[pattern]);
        errors++;
      end
    end
    $display("directed forwards: %0d at once, %0d after a stall, %0d through a hold, %0d stall then hold, %0d hold then stall, %0d from two write-back rows, %0d with h",
             forward_patterns[0], forward_patterns[1], forward_patterns[2], forward_patterns[3],
             forward_patterns[4], forward_patterns[5], forward_patterns[6]);

    if (stalls == 0 || bypass_reads == 0 || holds == 0 || drops == 0 || parity_rows == 0 ||
        late_flips == 0 || offers == 0 || parity_offers == 0 || copies[0] == 0 || copies[1] == 0 || copies[2] == 0 ||
        boundary_copies == 0 || low_priors == 0 || small_tables == 0 || forced_up == 0 || forced_down == 0 ||
        forced_low == 0) begin
      $display(
          "ERROR stimulus missed a case: stalls %0d, bypass %0d, holds %0d, drops %0d, parity %0d, late %0d, offers %0d (parity %0d), copies %0d/%0d/%0d, boundary %0d, priors -32 %0d, small %0d, forced %0d/%0d/%0d",
          stalls, bypass_reads, holds, drops, parity_rows, late_flips, offers, parity_offers, copies[0],
          copies[1], copies[2], boundary_copies, low_priors, small_tables, forced_up, forced_down, forced_low);
      errors++;
    end

    $display(
        "rows %0d (parity %0d), init rows %0d, stalls %0d, bypass reads %0d, holds %0d, drops %0d, late flips %0d, offers %0d, copies %0d/%0d/%0d, correction bits %0d, forced from a negative base %0d, from a non-negative base %0d, with prior -32 %0d",
        rows_checked, parity_rows, init_rows, stalls, bypass_reads, holds, drops, late_flips,
        offers, copies[0], copies[1], copies[2], corr_bits, forced_up, forced_down, forced_low);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

`default_nettype wire
