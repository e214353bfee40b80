`include "chv_defs.vh"
`default_nettype none

module tb_cnu;

  localparam int N_MAX = `CHV_N_MAX;
  localparam int M_MAX = `CHV_M_MAX;
  localparam int E_MAX = `CHV_E_MAX;
  localparam int LANES = `CHV_LANES;
  localparam int SNAPSHOTS = `CHV_SNAPSHOTS;
  localparam int W_MAX = `CHV_W_MAX;
  localparam int CPW = LANES / 4;
  localparam int DESC_W = $clog2(CPW);
  localparam int ROW_W = $clog2(W_MAX);
  localparam int POS_W = `CHV_POS_W;
  localparam int MSG_W = `CHV_MSG_W;
  localparam int Q_W = `CHV_Q_W;
  localparam int MSG_MAX = `CHV_MSG_MAX;
  localparam int POST_MAX = `CHV_POST_MAX;
  localparam int MAX_WEIGHT = `CHV_MAX_WEIGHT;
  localparam int MAG_W = `CHV_MAG_W;
  localparam int CS_DESC_W = 2 * MAG_W + POS_W;
  localparam int CS_ROW_W = LANES + CPW * CS_DESC_W;
  localparam int JOBS = 70;
  localparam int WATCHDOG = 400000;

  typedef struct {
    int descs;
    int slots;
    int weight[CPW];
    int start[CPW];
    int var_index[LANES];
    bit synd[CPW];
  } row_t;

  typedef struct {
    int min1n[CPW];
    int min2n[CPW];
    int pos[CPW];
    bit sign[LANES];
  } state_t;

  // a row in a pipeline stage, with its expected messages
  typedef struct {
    bit valid;
    bit drain;
    int row;
    bit parity;
    bit zero_r;
    bit first;
    bit last;
    int sweep;
    bit restore;
    state_t snap;
    state_t used;
    bit outside_valid[LANES];
    int outside_desc[LANES];
    int outside_pos[LANES];
    int outside_layout;
    int r_old[LANES];
    int msg[LANES];
    int q[LANES];
    int r_new[LANES];
  } flight_t;

  logic                    clk = 1'b0;
  logic                    rst_n = 1'b0;
  logic [             1:0] job_norm = '0;
  logic                    pipe_adv_front = 1'b0;
  logic                    pipe_adv_back = 1'b0;
  logic                    is_valid = 1'b0;
  logic [       ROW_W-1:0] is_row = '0;
  logic                    de_valid = 1'b0;
  logic [       ROW_W-1:0] de_row = '0;
  logic [       LANES-1:0] de_lane_valid = '0;
  logic [LANES*DESC_W-1:0] de_lane_desc = '0;
  logic [ LANES*POS_W-1:0] de_lane_pos = '0;
  logic [         CPW-1:0] de_desc_valid = '0;
  logic                    rd_valid = 1'b0;
  logic [       ROW_W-1:0] rd_row = '0;
  logic                    rd_zero_r = 1'b0;
  logic                    rd_restore = 1'b0;
  logic [    CS_ROW_W-1:0] rd_snap_cs = '0;
  logic [         CPW-1:0] rd_desc_synd = '0;
  wire  [ LANES*MSG_W-1:0] rd_r_old;
  logic                    sc_valid = 1'b0;
  logic [   LANES*Q_W-1:0] sc_q = '0;
  logic                    wb_valid = 1'b0;
  logic [       ROW_W-1:0] wb_row = '0;
  logic                    wb_parity = 1'b0;
  wire  [ LANES*MSG_W-1:0] wb_r_new;
  wire  [    CS_ROW_W-1:0] wb_cs_old;

  always #5 clk = ~clk;

  chv_cnu #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_norm      (job_norm),
      .pipe_adv_front(pipe_adv_front),
      .pipe_adv_back (pipe_adv_back),
      .is_valid      (is_valid),
      .is_row        (is_row),
      .de_valid      (de_valid),
      .de_row        (de_row),
      .de_lane_valid (de_lane_valid),
      .de_lane_desc  (de_lane_desc),
      .de_lane_pos   (de_lane_pos),
      .de_desc_valid (de_desc_valid),
      .rd_valid      (rd_valid),
      .rd_row        (rd_row),
      .rd_zero_r     (rd_zero_r),
      .rd_restore    (rd_restore),
      .rd_snap_cs    (rd_snap_cs),
      .rd_desc_synd  (rd_desc_synd),
      .rd_r_old      (rd_r_old),
      .sc_valid      (sc_valid),
      .sc_q          (sc_q),
      .wb_valid      (wb_valid),
      .wb_row        (wb_row),
      .wb_parity     (wb_parity),
      .wb_r_new      (wb_r_new),
      .wb_cs_old     (wb_cs_old)
  );

  // reference state
  row_t    rows                       [];
  state_t  check_state                [];
  int      post                       [];
  bit      pending                    [];
  int      rows_used;
  int      vars_used;
  int      norm_code;
  flight_t issue                      [$ ];
  flight_t issued;
  flight_t de;
  flight_t rd;
  flight_t sc;
  flight_t wb;
  flight_t pa;
  int      decide_at                  [int];
  int      drop_sweep = -1;
  int      sweep_count = 0;
  int      gap_percent;
  int      stall_percent;
  int      hold_percent;
  int      restore_percent;
  int      outside_percent;

  // statistics
  int      cycle = 0;
  int      errors = 0;
  int      rows_checked = 0;
  int      zero_rows = 0;
  int      parity_rows = 0;
  int      lanes_checked = 0;
  int      forwards_while_stalled = 0;
  int      rereads_same_cycle = 0;
  int      is_reads_on_write = 0;
  int      de_reads_on_write = 0;
  int      weight_one_checks = 0;
  int      stalls = 0;
  int      holds = 0;
  int      drops = 0;
  int      small_tables = 0;
  int      norms_seen = 0;
  int      restore_rows = 0;
  int      restore_lanes = 0;
  int      restore_is_reads_on_write = 0;
  int      restore_de_stalled_on_write = 0;
  int      restore_de_leaving_on_write = 0;
  int      restore_rd_stalled_on_write = 0;
  int      restore_rd_leaving_on_write = 0;
  int      restore_writes_forwarded = 0;
  int      outside_lanes_checked = 0;
  int      outside_laid_rows = 0;
  int      outside_scattered_rows = 0;
  int      outside_idle_rows = 0;
  int      state_fields_checked = 0;

  `include "chv_arith.svh"

  function automatic int lane_message(logic [LANES*MSG_W-1:0] bus, int lane);
    return int'($signed(bus[lane*MSG_W+:MSG_W]));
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
    empty.restore = 0;
    empty.outside_layout = 0;
    foreach (empty.outside_valid[lane]) empty.outside_valid[lane] = 0;
    return empty;
  endfunction

  // random table
  task automatic build_table(int row_count, int var_count, int idle_percent, int full_percent);
    int banks [LANES];
    int used;
    int limit;
    int style;

    rows = new[row_count];
    check_state = new[row_count];
    foreach (check_state[row]) begin
      for (int d = 0; d < CPW; d++) begin
        check_state[row].min1n[d] = $urandom_range(MSG_MAX);
        check_state[row].min2n[d] = $urandom_range(MSG_MAX);
        check_state[row].pos[d]   = $urandom_range(MAX_WEIGHT - 1);
      end
      for (int lane = 0; lane < LANES; lane++) check_state[row].sign[lane] = $urandom_range(1);
    end
    rows_used = row_count;
    vars_used = var_count;
    for (int row = 0; row < row_count; row++) begin
      style = $urandom_range(3);
      rows[row].descs = ($urandom_range(99) < idle_percent) ?
          0 : ($urandom_range(99) < full_percent) ? CPW : $urandom_range(CPW, 1);
      used = 0;
      for (int d = 0; d < CPW; d++) begin
        rows[row].weight[d] = 0;
        rows[row].start[d]  = used;
        rows[row].synd[d]   = $urandom_range(1);
        if (d < rows[row].descs) begin
          limit = LANES - used - (rows[row].descs - d - 1);
          if (limit > MAX_WEIGHT) limit = MAX_WEIGHT;
          case (style)
            0: rows[row].weight[d] = $urandom_range(limit, 1);
            1: rows[row].weight[d] = $urandom_range((limit < 3) ? limit : 3, 1);
            2: rows[row].weight[d] = limit;
            default: rows[row].weight[d] = $urandom_range(limit, (limit > 4) ? limit - 4 : 1);
          endcase
          used += rows[row].weight[d];
        end
      end
      rows[row].slots = used;

      foreach (banks[lane]) banks[lane] = lane;
      banks.shuffle();
      for (int lane = 0; lane < LANES; lane++) begin
        rows[row].var_index[lane] = banks[lane] + LANES * $urandom_range(var_count / LANES - 1);
      end
    end
  endtask

  // saved check-state row of a trial start, with min1n <= min2n and pos inside the check
  function automatic state_t random_snapshot(int row);
    state_t snap;
    for (int d = 0; d < CPW; d++) begin
      snap.min1n[d] = $urandom_range(MSG_MAX);
      snap.min2n[d] = $urandom_range(MSG_MAX, snap.min1n[d]);
      snap.pos[d] = (d < rows[row].descs) ? $urandom_range(rows[row].weight[d] - 1) :
          $urandom_range((1 << POS_W) - 1);
    end
    for (int lane = 0; lane < LANES; lane++) snap.sign[lane] = $urandom_range(1);
    return snap;
  endfunction

  // active lanes of invalid descriptors past the valid checks
  task automatic fill_outside(ref flight_t entry);
    row_t row;
    int   lane;
    int   weight;

    row = rows[entry.row];
    foreach (entry.outside_valid[slot]) begin
      entry.outside_valid[slot] = 0;
      entry.outside_desc[slot]  = 0;
      entry.outside_pos[slot]   = 0;
    end
    entry.outside_layout = 0;
    if (row.descs == CPW || row.slots == LANES || $urandom_range(99) >= outside_percent) return;

    lane = row.slots;
    entry.outside_layout = $urandom_range(2, 1);
    if (entry.outside_layout == 1) begin
      for (int d = row.descs; d < CPW && lane < LANES; d++) begin
        weight = $urandom_range(MAX_WEIGHT, 1);
        for (int j = 0; j < weight && lane < LANES; j++) begin
          entry.outside_valid[lane] = 1;
          entry.outside_desc[lane]  = d;
          entry.outside_pos[lane]   = j;
          lane++;
        end
      end
    end else begin
      while (lane < LANES) begin
        entry.outside_valid[lane] = $urandom_range(3) != 0;
        entry.outside_desc[lane]  = $urandom_range(CPW - 1, row.descs);
        entry.outside_pos[lane]   = $urandom_range((1 << POS_W) - 1);
        lane++;
      end
    end
  endtask

  task automatic queue_sweep(bit zero_r, bit follows, bit parity);
    flight_t entry;

    entry = bubble();
    for (int row = 0; row < rows_used; row++) begin
      entry.valid   = 1;
      entry.row     = row;
      entry.parity  = parity;
      entry.zero_r  = zero_r;
      entry.first   = follows && row == 0;
      entry.last    = row == rows_used - 1;
      entry.sweep   = sweep_count;
      entry.restore = !zero_r && !parity && $urandom_range(99) < restore_percent;
      if (entry.restore) entry.snap = random_snapshot(row);
      fill_outside(entry);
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

  // check update of one row in table order, steps 1 to 6
  task automatic compute_row(ref flight_t entry);
    row_t row;
    int   lane;
    int   q         [LANES];
    int   magnitude;
    int   min1;
    int   min2;
    int   position;
    bit   sign_all;
    int   min1n;
    int   min2n;
    state_t source;

    row = rows[entry.row];
    source = entry.restore ? entry.snap : check_state[entry.row];
    entry.used = source;
    if (entry.zero_r) begin
      for (int d = 0; d < CPW; d++) begin
        entry.used.min1n[d] = 0;
        entry.used.min2n[d] = 0;
        entry.used.pos[d]   = 0;
      end
      foreach (entry.used.sign[slot]) entry.used.sign[slot] = 0;
    end
    for (int slot = 0; slot < LANES; slot++) begin
      entry.r_old[slot] = 0;
      entry.msg[slot]   = $urandom_range(62) - MSG_MAX;
      entry.q[slot]     = $urandom_range(2 * (POST_MAX + MSG_MAX)) - POST_MAX - MSG_MAX;
      entry.r_new[slot] = 0;
    end

    for (int d = 0; d < row.descs; d++) begin
      for (int j = 0; j < row.weight[d]; j++) begin
        lane = row.start[d] + j;
        if (!entry.zero_r) begin
          entry.r_old[lane] = (j == source.pos[d]) ? source.min2n[d] : source.min1n[d];
          if (source.sign[lane]) entry.r_old[lane] = -entry.r_old[lane];
        end
      end
      if (entry.parity) continue;

      min1 = MSG_MAX + 1;
      min2 = MSG_MAX;
      position = 0;
      sign_all = row.synd[d];
      for (int j = 0; j < row.weight[d]; j++) begin
        lane = row.start[d] + j;
        q[lane] = post[row.var_index[lane]] - entry.r_old[lane];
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
      if (row.weight[d] == 1) weight_one_checks++;

      min1n = chv_normalize(norm_code, min1);
      min2n = chv_normalize(norm_code, min2);
      check_state[entry.row].min1n[d] = min1n;
      check_state[entry.row].min2n[d] = min2n;
      check_state[entry.row].pos[d] = position;
      for (int j = 0; j < row.weight[d]; j++) begin
        lane = row.start[d] + j;
        check_state[entry.row].sign[lane] = sign_all ^ (entry.msg[lane] < 0);
        entry.r_new[lane] = (j == position) ? min2n : min1n;
        if (check_state[entry.row].sign[lane]) entry.r_new[lane] = -entry.r_new[lane];
        post[row.var_index[lane]] = chv_sat8(q[lane] + entry.r_new[lane]);
      end
    end
  endtask

  function automatic bit shares_one(int var_index);
    for (int other = 0; other < rows[wb.row].slots; other++) begin
      if (rows[wb.row].var_index[other] == var_index) return 1;
    end
    return 0;
  endfunction

  function automatic bit any_pending_unwritten(bit writing);
    for (int lane = 0; lane < rows[rd.row].slots; lane++) begin
      if (pending[rows[rd.row].var_index[lane]] && !(writing && shares_one(
              rows[rd.row].var_index[lane]
          )))
        return 1;
    end
    return 0;
  endfunction

  // row format of the check-state memory, snapshots and wb_cs_old
  function automatic logic [CS_ROW_W-1:0] pack_state(state_t state);
    logic [CS_ROW_W-1:0] packed_row;
    for (int lane = 0; lane < LANES; lane++) packed_row[lane] = state.sign[lane];
    for (int d = 0; d < CPW; d++) begin
      packed_row[LANES+CS_DESC_W*d+:POS_W]             = POS_W'(state.pos[d]);
      packed_row[LANES+CS_DESC_W*d+POS_W+:MAG_W]       = MAG_W'(state.min2n[d]);
      packed_row[LANES+CS_DESC_W*d+POS_W+MAG_W+:MAG_W] = MAG_W'(state.min1n[d]);
    end
    return packed_row;
  endfunction

  task automatic drive();
    is_valid      = issued.valid;
    is_row        = issued.valid ? issued.row : $urandom();
    de_valid      = de.valid;
    de_row        = de.valid ? de.row : $urandom();
    de_lane_valid = '0;
    de_desc_valid = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      de_lane_desc[lane*DESC_W+:DESC_W] = $urandom();
      de_lane_pos[lane*POS_W+:POS_W]    = $urandom();
    end
    if (de.valid) begin
      for (int d = 0; d < rows[de.row].descs; d++) begin
        de_desc_valid[d] = 1'b1;
        for (int j = 0; j < rows[de.row].weight[d]; j++) begin
          de_lane_valid[rows[de.row].start[d]+j] = 1'b1;
          de_lane_desc[(rows[de.row].start[d]+j)*DESC_W+:DESC_W] = d;
          de_lane_pos[(rows[de.row].start[d]+j)*POS_W+:POS_W] = j;
        end
      end
      for (int lane = rows[de.row].slots; lane < LANES; lane++) begin
        if (de.outside_valid[lane]) begin
          de_lane_valid[lane] = 1'b1;
          de_lane_desc[lane*DESC_W+:DESC_W] = de.outside_desc[lane];
          de_lane_pos[lane*POS_W+:POS_W] = de.outside_pos[lane];
        end
      end
    end else begin
      de_lane_valid = {LANES{$urandom()}};
      de_desc_valid = $urandom();
    end

    rd_valid     = rd.valid;
    rd_row       = rd.valid ? rd.row : $urandom();
    rd_zero_r    = rd.valid ? rd.zero_r : $urandom_range(1);
    rd_restore   = rd.valid ? rd.restore : $urandom_range(1);
    for (int bit_index = 0; bit_index < CS_ROW_W; bit_index++) rd_snap_cs[bit_index] = $urandom_range(1);
    if (rd.valid && rd.restore) rd_snap_cs = pack_state(rd.snap);
    rd_desc_synd = $urandom();
    if (rd.valid) begin
      for (int d = 0; d < rows[rd.row].descs; d++) rd_desc_synd[d] = rows[rd.row].synd[d];
    end

    sc_valid = sc.valid;
    for (int lane = 0; lane < LANES; lane++) begin
      if (sc.valid && !sc.parity && lane < rows[sc.row].slots) sc_q[lane*Q_W+:Q_W] = sc.q[lane];
      else if ($urandom_range(1)) sc_q[lane*Q_W+:Q_W] = $urandom_range(6) - 3;
      else sc_q[lane*Q_W+:Q_W] = $urandom_range(2 * (POST_MAX + MSG_MAX)) - POST_MAX - MSG_MAX;
    end

    wb_valid  = wb.valid;
    wb_row    = wb.valid ? wb.row : $urandom();
    wb_parity = wb.valid ? wb.parity : $urandom_range(1);
  endtask

  task automatic check_rd();
    int checked;

    // the first sweep reads a row of zeros, which decodes to zero in every lane
    checked = rd.zero_r ? LANES : rows[rd.row].slots;
    for (int lane = 0; lane < checked; lane++) begin
      lanes_checked++;
      if (rd.restore) restore_lanes++;
      if (rd_r_old[lane*MSG_W+:MSG_W] !== MSG_W'(rd.r_old[lane])) begin
        $display("ERROR cycle %0d: rd_r_old row %0d sweep %0d lane %0d is %0d, expected %0d%s",
                 cycle, rd.row, rd.sweep, lane, lane_message(rd_r_old, lane), rd.r_old[lane],
                 rd.parity ? " (parity row)" : rd.restore ? " (restore row)" : "");
        errors++;
      end
    end
  endtask

  task automatic check_wb();
    for (int lane = 0; lane < rows[wb.row].slots; lane++) begin
      lanes_checked++;
      if (wb_r_new[lane*MSG_W+:MSG_W] !== MSG_W'(wb.r_new[lane])) begin
        $display("ERROR cycle %0d: wb_r_new row %0d sweep %0d lane %0d is %0d, expected %0d%s",
                 cycle, wb.row, wb.sweep, lane, lane_message(wb_r_new, lane), wb.r_new[lane],
                 pipe_adv_back ? "" : " (held)");
        errors++;
      end
    end

    for (int lane = rows[wb.row].slots; lane < LANES; lane++) begin
      if (!wb.outside_valid[lane]) continue;
      outside_lanes_checked++;
      if (wb_r_new[lane*MSG_W+:MSG_W] !== '0) begin
        $display("ERROR cycle %0d: wb_r_new row %0d sweep %0d lane %0d of invalid descriptor %0d is %0d, expected 0",
                 cycle, wb.row, wb.sweep, lane, wb.outside_desc[lane], lane_message(wb_r_new, lane));
        errors++;
      end
    end
  endtask

  // check-state row used in RD, carried to WB, compared on valid descriptors and their lanes
  task automatic check_state_old();
    logic [CS_ROW_W-1:0] expected;
    logic [CS_ROW_W-1:0] compared;
    row_t                row;

    row = rows[wb.row];
    expected = pack_state(wb.used);
    compared = '0;
    for (int lane = 0; lane < row.slots; lane++) compared[lane] = 1'b1;
    for (int d = 0; d < row.descs; d++) compared[LANES+CS_DESC_W*d+:CS_DESC_W] = '1;
    state_fields_checked += row.descs;
    if (((wb_cs_old ^ expected) & compared) !== '0) begin
      $display("ERROR cycle %0d: wb_cs_old row %0d sweep %0d is %h, expected %h on mask %h%s",
               cycle, wb.row, wb.sweep, wb_cs_old, expected, compared,
               wb.restore ? " (restore row)" : wb.zero_r ? " (first sweep)" : "");
      errors++;
    end
  endtask

  function automatic bit pipeline_busy();
    return de.valid || rd.valid || sc.valid || wb.valid || pa.valid;
  endfunction

  function automatic flight_t next_issue();
    if (issue.size() != 0 && issue[0].drain) begin
      if (pipeline_busy()) return bubble();
      void'(issue.pop_front());
    end
    if (issue.size() == 0) return bubble();
    return issue.pop_front();
  endfunction

  task automatic step();
    bit hold;
    bit stall;
    bit writing;
    bit dropping;

    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) begin
      $display("ERROR cycle %0d: watchdog, the test did not finish", cycle);
      $fatal(1, "watchdog");
    end

    // stage control of the run controller
    dropping = drop_sweep >= 0 && decide_at.exists(drop_sweep) && decide_at[drop_sweep] == cycle;
    hold = wb.valid && wb.first &&
        !(decide_at.exists(wb.sweep - 1) && decide_at[wb.sweep-1] <= cycle);
    if (wb.valid && !hold && $urandom_range(99) < hold_percent) hold = 1;
    if (dropping) hold = 1;
    writing = wb.valid && !hold && !wb.parity;
    stall   = 0;
    if (rd.valid && !rd.parity) begin
      stall = any_pending_unwritten(writing) || $urandom_range(99) < stall_percent;

      // keep a reread of the row being written in RD for a cycle, so the write is forwarded
      if (writing && wb.row == rd.row && $urandom_range(1)) stall = 1;
    end
    if (hold) holds++;
    if (stall && !hold) stalls++;

    drive();
    pipe_adv_back  = !hold;
    pipe_adv_front = !hold && !stall;
    #1;

    // reference update in row order, when the row leaves RD
    if (rd.valid && pipe_adv_front) begin
      if (writing && wb.row == rd.row) rereads_same_cycle++;
      compute_row(rd);
      rows_checked++;
      if (rd.zero_r) zero_rows++;
      if (rd.parity) parity_rows++;
      if (rd.restore) restore_rows++;
      check_rd();
    end
    if (rd.valid && !pipe_adv_front && writing && wb.row == rd.row) forwards_while_stalled++;
    if (issued.valid && writing && issued.row == wb.row) is_reads_on_write++;
    if (de.valid && writing && de.row == wb.row) de_reads_on_write++;

    // same-row writes that meet a restore row, and restore writes that are forwarded
    if (writing) begin
      if (issued.valid && issued.restore && issued.row == wb.row && pipe_adv_front)
        restore_is_reads_on_write++;
      if (de.valid && de.restore && de.row == wb.row) begin
        if (pipe_adv_front) restore_de_leaving_on_write++;
        else restore_de_stalled_on_write++;
      end
      if (rd.valid && rd.restore && rd.row == wb.row) begin
        if (pipe_adv_front) restore_rd_leaving_on_write++;
        else restore_rd_stalled_on_write++;
      end
      if (wb.restore && ((issued.valid && !issued.restore && issued.row == wb.row) ||
                         (de.valid && !de.restore && de.row == wb.row) ||
                         (rd.valid && !rd.restore && !rd.parity && rd.row == wb.row)))
        restore_writes_forwarded++;
    end
    if (wb.valid && !wb.parity && pipe_adv_back && wb.outside_layout != 0) begin
      if (rows[wb.row].descs == 0) outside_idle_rows++;
      if (wb.outside_layout == 1) outside_laid_rows++;
      else outside_scattered_rows++;
    end
    if (wb.valid && !wb.parity) check_wb();
    if (wb.valid) check_state_old();

    // clock edge
    if (writing) begin
      for (int lane = 0; lane < rows[wb.row].slots; lane++)
      pending[rows[wb.row].var_index[lane]] = 0;
    end
    if (pa.valid && pa.last) decide_at[pa.sweep] = cycle + 1;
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
      de = issued;
      issued = next_issue();
    end
    if (dropping) begin
      issued = bubble();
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
    while (issue.size() != 0 || issued.valid || pipeline_busy()) step();
    step();
  endtask

  task automatic run_job(int job);
    int row_count;
    int var_count;
    int sweeps;
    int ending;

    // the normalization only changes between jobs with the pipeline empty
    norm_code = job % 4;
    if (job >= 8) norm_code = $urandom_range(3);
    job_norm = norm_code;
    norms_seen |= 1 << norm_code;
    repeat (2) step();

    case ($urandom_range(
        9
    ))
      0, 1:    row_count = 1;
      2:       row_count = 2;
      3:       row_count = 3;
      4, 5, 6: row_count = $urandom_range(12, 4);
      7, 8:    row_count = $urandom_range(40, 13);
      default: row_count = $urandom_range(W_MAX, W_MAX - 8);
    endcase
    if (row_count <= 2) small_tables++;
    var_count = LANES * $urandom_range(4, 1);
    if ($urandom_range(4) == 0) var_count = N_MAX;
    build_table(row_count, var_count, $urandom_range(3) == 0 ? 25 : 5, $urandom_range(3
                ) == 0 ? 60 : 10);

    post = new[N_MAX];
    pending = new[N_MAX];
    foreach (post[v]) post[v] = $urandom_range(62) - 31;

    gap_percent   = ($urandom_range(2) == 0) ? 0 : $urandom_range(30);
    stall_percent = $urandom_range(2) * 10;
    hold_percent  = ($urandom_range(3) == 0) ? 5 : 0;
    restore_percent = ($urandom_range(3) == 0) ? 100 : $urandom_range(2) * 25;
    if (row_count <= 4 && restore_percent == 0) restore_percent = 50;
    outside_percent = ($urandom_range(3) == 0) ? 0 : 50 + $urandom_range(1) * 50;
    sweeps        = (row_count > 64) ? $urandom_range(2, 1) : $urandom_range(6, 1);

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
    end else if (ending == 2) begin
      drop_sweep = sweep_count - 1;
      queue_sweep(0, 1, 0);
    end
    run_until_idle();
    drop_sweep = -1;
    decide_at.delete();
  endtask

  initial begin
    int seed_value;

    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    process::self().srandom(seed_value);
    issued = bubble();
    de = bubble();
    rd = bubble();
    sc = bubble();
    wb = bubble();
    pa = bubble();
    rows = new[1];
    build_table(1, LANES, 0, 0);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step();

    for (int job = 0; job < JOBS; job++) run_job(job);
    repeat (4) step();

    if (zero_rows == 0 || parity_rows == 0 || forwards_while_stalled == 0 || rereads_same_cycle == 0 ||
        is_reads_on_write == 0 || de_reads_on_write == 0 || weight_one_checks == 0 || stalls == 0 || holds == 0 ||
        drops == 0 || small_tables == 0 || norms_seen != 15) begin
      $display(
          "ERROR stimulus missed a case: zero %0d, parity %0d, rereads %0d/%0d, is reads %0d, de writes %0d, weight one %0d, stalls %0d, holds %0d, drops %0d, small %0d, norms %b",
          zero_rows, parity_rows, forwards_while_stalled, rereads_same_cycle, is_reads_on_write,
          de_reads_on_write, weight_one_checks, stalls, holds, drops, small_tables,
          norms_seen[3:0]);
      errors++;
    end

    if (restore_rows == 0 || restore_is_reads_on_write == 0 || restore_de_stalled_on_write == 0 ||
        restore_de_leaving_on_write == 0 || restore_rd_stalled_on_write == 0 ||
        restore_rd_leaving_on_write == 0 || restore_writes_forwarded == 0) begin
      $display(
          "ERROR stimulus missed a restore case: rows %0d, writes in IS %0d, DE held %0d, DE leaving %0d, RD held %0d, RD leaving %0d, forwarded %0d",
          restore_rows, restore_is_reads_on_write, restore_de_stalled_on_write,
          restore_de_leaving_on_write, restore_rd_stalled_on_write, restore_rd_leaving_on_write,
          restore_writes_forwarded);
      errors++;
    end
    if (outside_lanes_checked == 0 || outside_laid_rows == 0 || outside_scattered_rows == 0 ||
        outside_idle_rows == 0 || state_fields_checked == 0) begin
      $display(
          "ERROR stimulus missed an invalid descriptor case: lanes %0d, laid rows %0d, scattered rows %0d, idle rows %0d, state fields %0d",
          outside_lanes_checked, outside_laid_rows, outside_scattered_rows, outside_idle_rows,
          state_fields_checked);
      errors++;
    end

    $display(
        "rows %0d (first sweep %0d, parity %0d), lanes compared %0d, rereads while stalled %0d, same cycle %0d, reads on a write %0d, writes in DE %0d, stalls %0d, holds %0d, drops %0d",
        rows_checked, zero_rows, parity_rows, lanes_checked, forwards_while_stalled,
        rereads_same_cycle, is_reads_on_write, de_reads_on_write, stalls, holds, drops);
    $display(
        "restore rows %0d, lanes %0d, same-row writes at the IS read %0d, in DE held %0d, leaving DE %0d, in RD held %0d, leaving RD %0d, restore writes forwarded %0d",
        restore_rows, restore_lanes, restore_is_reads_on_write, restore_de_stalled_on_write,
        restore_de_leaving_on_write, restore_rd_stalled_on_write, restore_rd_leaving_on_write,
        restore_writes_forwarded);
    $display(
        "invalid descriptor lanes checked %0d, rows laid out %0d, scattered %0d, idle %0d, check-state descriptors compared %0d",
        outside_lanes_checked, outside_laid_rows, outside_scattered_rows, outside_idle_rows,
        state_fields_checked);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule

`default_nettype wire
