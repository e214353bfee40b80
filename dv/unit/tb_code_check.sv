`include "chv_defs.vh"
`default_nettype none

module tb_code_check;

  localparam int N_MAX = `CHV_N_MAX;
  localparam int M_MAX = `CHV_M_MAX;
  localparam int E_MAX = `CHV_E_MAX;
  localparam int LANES = `CHV_LANES;
  localparam int SNAPSHOTS = `CHV_SNAPSHOTS;
  localparam int W_MAX = `CHV_W_MAX;
  localparam int MAX_WEIGHT = `CHV_MAX_WEIGHT;
  localparam int WEIGHT_W = `CHV_WEIGHT_W;
  localparam int CPW = LANES / 4;
  localparam int VAR_W = $clog2(N_MAX);
  localparam int CHK_W = $clog2(M_MAX);
  localparam int ROW_W = $clog2(W_MAX);
  localparam int BANK_W = $clog2(LANES);
  localparam int SLOTS_W = $clog2(LANES + 1);
  localparam int START_W = (CPW - 1) * BANK_W;
  localparam int WATCHDOG = M_MAX + 2 * W_MAX + 100;

  // a fault in one of the last rows is found after the last row has been issued
  localparam int TAIL_ROWS = 4;

  localparam byte ERR_NONE = `CHV_ERR_NONE;
  localparam byte ERR_DIMS = `CHV_ERR_DIMS;
  localparam byte ERR_WEIGHT = `CHV_ERR_WEIGHT;
  localparam byte ERR_ROW_OVERFLOW = `CHV_ERR_ROW_OVERFLOW;
  localparam byte ERR_CHECK_RANGE = `CHV_ERR_CHECK_RANGE;
  localparam byte ERR_CHECK_REPEAT = `CHV_ERR_CHECK_REPEAT;
  localparam byte ERR_VAR_RANGE = `CHV_ERR_VAR_RANGE;
  localparam byte ERR_BANK_CONFLICT = `CHV_ERR_BANK_CONFLICT;
  localparam byte ERR_LAYER_REPEAT = `CHV_ERR_LAYER_REPEAT;
  localparam byte ERR_EDGES = `CHV_ERR_EDGES;
  localparam byte ERR_CHECK_MISSING = `CHV_ERR_CHECK_MISSING;

  typedef struct {
    bit forward;
    int row;
    logic [LANES-1:0] occur;
    logic [START_W-1:0] start;
    logic [SLOTS_W-1:0] slots;
  } flag_write_t;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       start = 1'b0;
  logic [               12:0] start_n = '0;
  logic [               11:0] start_m = '0;
  logic [                9:0] start_w = '0;
  logic                       busy;
  logic                       finish;
  logic                       finish_failed;
  logic [     `CHV_ERR_W-1:0] finish_err;
  logic [                9:0] finish_row;
  logic [                7:0] finish_index;
  logic                       row_rd_en;
  logic [          ROW_W-1:0] row_rd_addr;
  logic [    LANES*VAR_W-1:0] row_var;
  logic [          LANES-1:0] row_var_oor;
  logic [      CPW*CHK_W-1:0] row_check;
  logic [            CPW-1:0] row_check_oor;
  logic [   CPW*WEIGHT_W-1:0] row_weight;
  logic [            CPW-1:0] row_desc_valid;
  logic                       row_layer_end;
  logic                       flag_wr_en;
  logic                       flag_wr_forward;
  logic [          ROW_W-1:0] flag_wr_addr;
  logic [          LANES-1:0] flag_wr_occur;
  logic [        START_W-1:0] flag_wr_start;
  logic [        SLOTS_W-1:0] flag_wr_slots;

  always #5 clk = ~clk;

  chv_code_check #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .start_n        (start_n),
      .start_m        (start_m),
      .start_w        (start_w),
      .busy           (busy),
      .finish         (finish),
      .finish_failed  (finish_failed),
      .finish_err     (finish_err),
      .finish_row     (finish_row),
      .finish_index   (finish_index),
      .row_rd_en      (row_rd_en),
      .row_rd_addr    (row_rd_addr),
      .row_var        (row_var),
      .row_var_oor    (row_var_oor),
      .row_check      (row_check),
      .row_check_oor  (row_check_oor),
      .row_weight     (row_weight),
      .row_desc_valid (row_desc_valid),
      .row_layer_end  (row_layer_end),
      .flag_wr_en     (flag_wr_en),
      .flag_wr_forward(flag_wr_forward),
      .flag_wr_addr   (flag_wr_addr),
      .flag_wr_occur  (flag_wr_occur),
      .flag_wr_start  (flag_wr_start),
      .flag_wr_slots  (flag_wr_slots)
  );

  // table as the host wrote it, 16-bit indices
  int slot_value [W_MAX*LANES];
  int desc_check [ W_MAX*CPW];
  int desc_weight[ W_MAX*CPW];
  bit desc_valid [ W_MAX*CPW];
  bit layer_end  [     W_MAX];

  int errors = 0;

  // table memory, data one cycle after the read
  always @(posedge clk) begin
    if (row_rd_en) begin
      if (row_rd_addr >= W_MAX) begin
        $error("row %0d read past W_MAX", row_rd_addr);
        errors++;
      end else begin
        for (int j = 0; j < LANES; j++) begin
          row_var[j*VAR_W+:VAR_W] <= slot_value[row_rd_addr*LANES+j][VAR_W-1:0];
          row_var_oor[j] <= |(slot_value[row_rd_addr*LANES+j] >> VAR_W);
        end
        for (int d = 0; d < CPW; d++) begin
          row_check[d*CHK_W+:CHK_W] <= desc_check[row_rd_addr*CPW+d][CHK_W-1:0];
          row_check_oor[d] <= |(desc_check[row_rd_addr*CPW+d] >> CHK_W);
          row_weight[d*WEIGHT_W+:WEIGHT_W] <= desc_weight[row_rd_addr*CPW+d][WEIGHT_W-1:0];
          row_desc_valid[d] <= desc_valid[row_rd_addr*CPW+d];
        end
        row_layer_end <= layer_end[row_rd_addr];
      end
    end
  end

  // port record of the commit under way
  int          cycle = 0;
  int          start_cycle;
  int          finish_cycle;
  int          finishes;
  logic        got_failed;
  logic [ 7:0] got_err;
  logic [ 9:0] got_row;
  logic [ 7:0] got_index;
  flag_write_t writes      [$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && flag_wr_en) begin
      flag_write_t entry;
      entry.forward = flag_wr_forward;
      entry.row = flag_wr_addr;
      entry.occur = flag_wr_occur;
      entry.start = flag_wr_start;
      entry.slots = flag_wr_slots;
      writes.push_back(entry);
    end
    if (rst_n && finish) begin
      finishes <= finishes + 1;
      finish_cycle <= cycle - start_cycle;
      got_failed <= finish_failed;
      got_err <= finish_err;
      got_row <= finish_row;
      got_index <= finish_index;
    end
  end

  // expected fault and occurrence flags
  byte exp_code;
  int  exp_row;
  int  exp_index;
  bit  exp_first [W_MAX*LANES];
  bit  exp_last  [W_MAX*LANES];

  function automatic int active_slots(int r);
    int sum = 0;
    for (int d = 0; d < CPW && desc_valid[r*CPW+d]; d++) sum += desc_weight[r*CPW+d];
    return sum;
  endfunction

  function automatic void fault(byte code, int r, int index);
    exp_code  = code;
    exp_row   = r;
    exp_index = index;
  endfunction

  function automatic void model(int n, int m, int w);
    bit seen_check[int];
    bit in_layer[int];
    int seen_at[int];
    int edges = 0;
    int descs = 0;
    fault(ERR_NONE, 0, 0);

    if (n < 1 || n > N_MAX || m < 1 || m > M_MAX || w < 1 || w > W_MAX) begin
      fault(ERR_DIMS, 0, 0);
      return;
    end

    for (int r = 0; r < w; r++) begin
      int sum = 0;
      int count = 0;
      bit gap = 0;

      for (int d = 0; d < CPW; d++) begin
        if (desc_valid[r*CPW+d] && (desc_weight[r*CPW+d] == 0 || desc_weight[r*CPW+d] > MAX_WEIGHT)) begin
          fault(ERR_WEIGHT, r, d);
          return;
        end
      end

      for (int d = 0; d < CPW; d++) begin
        if (!desc_valid[r*CPW+d]) begin
          gap = 1;
          continue;
        end
        sum += desc_weight[r*CPW+d];
        if (gap || sum > LANES) begin
          fault(ERR_ROW_OVERFLOW, r, d);
          return;
        end
        count++;
      end

      for (int d = 0; d < count; d++) begin
        if (desc_check[r*CPW+d] >= m) begin
          fault(ERR_CHECK_RANGE, r, d);
          return;
        end
      end

      for (int d = 0; d < count; d++) begin
        if (seen_check.exists(desc_check[r*CPW+d])) begin
          fault(ERR_CHECK_REPEAT, r, d);
          return;
        end
        seen_check[desc_check[r*CPW+d]] = 1;
      end

      for (int j = 0; j < sum; j++) begin
        if (slot_value[r*LANES+j] >= n) begin
          fault(ERR_VAR_RANGE, r, j);
          return;
        end
      end

      for (int j = 0; j < sum; j++) begin
        for (int i = 0; i < j; i++) begin
          if (slot_value[r*LANES+i] % LANES == slot_value[r*LANES+j] % LANES) begin
            fault(ERR_BANK_CONFLICT, r, j);
            return;
          end
        end
      end

      for (int j = 0; j < sum; j++) begin
        if (in_layer.exists(slot_value[r*LANES+j])) begin
          fault(ERR_LAYER_REPEAT, r, j);
          return;
        end
      end
      for (int j = 0; j < sum; j++) in_layer[slot_value[r*LANES+j]] = 1;
      if (layer_end[r]) in_layer.delete();

      // first and last occurrence in table order
      for (int j = 0; j < LANES; j++) begin
        exp_first[r*LANES+j] = 0;
        exp_last[r*LANES+j]  = 0;
      end
      for (int j = 0; j < sum; j++) begin
        int v = slot_value[r*LANES+j];
        if (!seen_at.exists(v)) exp_first[r*LANES+j] = 1;
        else exp_last[seen_at[v]] = 0;
        exp_last[r*LANES+j] = 1;
        seen_at[v] = r * LANES + j;
      end
      edges += sum;
      descs += count;
    end

    if (edges > E_MAX) fault(ERR_EDGES, 0, 0);
    else if (descs < m) fault(ERR_CHECK_MISSING, 0, 0);
  endfunction

  // flag row of a row without a fault
  function automatic flag_write_t expected_write(bit forward, int r);
    flag_write_t entry;
    int sum = 0;
    entry.forward = forward;
    entry.row = r;
    entry.occur = '0;
    for (int d = 0; d < CPW; d++) begin
      if (d > 0) entry.start[(d-1)*BANK_W+:BANK_W] = sum[BANK_W-1:0];
      if (desc_valid[r*CPW+d]) sum += desc_weight[r*CPW+d];
    end
    entry.slots = sum[SLOTS_W-1:0];
    for (int j = 0; j < sum; j++) entry.occur[j] = forward ? exp_first[r*LANES+j] : exp_last[r*LANES+j];
    return entry;
  endfunction

  // table generation
  int gen_n;
  int gen_m;
  int gen_w;

  // a table that passes, with m set to its descriptor count, full rows of weight 16 if asked
  function automatic void passing_table(int w, int n, bit full);
    int layer[$];
    int checks[$];
    int descs = 0;
    gen_w = w;
    gen_n = n;

    for (int r = 0; r < w; r++) begin
      int weights[$];
      int banks[$];
      int total = 0;
      int count;
      bit placed;

      // descriptors, with an idle row now and then
      count = full ? CPW : (($urandom_range(7) == 0) ? 0 : $urandom_range(CPW, 1));
      for (int d = 0; d < count; d++) begin
        int room = ((n < LANES) ? n : LANES) - total;
        int weight;
        if (room == 0) break;
        weight = (room < MAX_WEIGHT) ? room : MAX_WEIGHT;
        if (!full) weight = $urandom_range(weight, 1);
        weights.push_back(weight);
        total += weight;
      end
      for (int d = 0; d < CPW; d++) begin
        desc_valid[r*CPW+d]  = d < weights.size();
        desc_weight[r*CPW+d] = (d < weights.size()) ? weights[d] : $urandom_range(31);
        desc_check[r*CPW+d]  = $urandom_range(16'hffff);
      end
      descs += weights.size();

      // slots in distinct banks, no variable twice in a layer
      if (r > 0 && (layer.size() > n / 2 || $urandom_range(3) == 0)) begin
        layer_end[r-1] = 1;
        layer.delete();
      end
      placed = 0;
      for (int attempt = 0; attempt < 4 && !placed; attempt++) begin
        placed = 1;
        banks.delete();
        for (int b = 0; b < LANES && b < n; b++) banks.push_back(b);
        banks.shuffle();
        for (int j = 0; j < total && placed; j++) begin
          bit found = 0;
          for (int tries = 0; tries < 16 && !found; tries++) begin
            int v = banks[j] + LANES * $urandom_range((n - 1 - banks[j]) / LANES);
            bit used = 0;
            foreach (layer[k]) if (layer[k] == v) used = 1;
            if (!used) begin
              slot_value[r*LANES+j] = v;
              found = 1;
            end
          end
          if (!found) placed = 0;
        end
        if (!placed && r > 0) begin
          layer_end[r-1] = 1;
          layer.delete();
        end
      end
      if (!placed) $fatal(1, "row %0d could not be placed", r);
      for (int j = 0; j < total; j++) layer.push_back(slot_value[r*LANES+j]);
      for (int j = total; j < LANES; j++) slot_value[r*LANES+j] = $urandom_range(16'hffff);
      layer_end[r] = 0;
    end
    layer_end[w-1] = $urandom_range(1);

    // every check once, in random order
    for (int c = 0; c < descs; c++) checks.push_back(c);
    checks.shuffle();
    for (int r = 0; r < w; r++) begin
      for (int d = 0; d < CPW && desc_valid[r*CPW+d]; d++) desc_check[r*CPW+d] = checks.pop_front();
    end
    gen_m = descs;
  endfunction

  function automatic int valid_count(int r);
    int count = 0;
    while (count < CPW && desc_valid[r*CPW+count]) count++;
    return count;
  endfunction

  // one fault of the given kind in row r, where the row leaves room for it
  function automatic void plant(byte kind, int r);
    int count = valid_count(r);
    int sum = active_slots(r);

    case (kind)
      ERR_WEIGHT: begin
        if (count > 0) desc_weight[r*CPW+$urandom_range(count-1)] = $urandom_range(1) ? 0 : $urandom_range(31, 17);
      end

      ERR_ROW_OVERFLOW: begin
        if (count < CPW - 1 && $urandom_range(1)) begin
          int d = $urandom_range(CPW - 1, count + 1);
          desc_valid[r*CPW+d]  = 1;
          desc_weight[r*CPW+d] = $urandom_range(MAX_WEIGHT, 1);
        end else if (count > 0) begin
          desc_weight[r*CPW+$urandom_range(count-1)] = MAX_WEIGHT;
          if (count < CPW) begin
            desc_valid[r*CPW+count]  = 1;
            desc_weight[r*CPW+count] = MAX_WEIGHT;
          end
        end
      end

      ERR_CHECK_RANGE: begin
        if (count > 0) begin
          desc_check[r*CPW+$urandom_range(count-1)] = $urandom_range(1) ? gen_m + $urandom_range(7) :
              $urandom_range(16'hffff, 1 << CHK_W);
        end
      end

      // from the row before half of the time, which meets the write of that row's checks
      ERR_CHECK_REPEAT: begin
        if (count > 0) begin
          int d = $urandom_range(count - 1);
          int other = (r > 0 && $urandom_range(1)) ? r - 1 : $urandom_range(r);
          int other_count = valid_count(other);
          if (other == r && d > 0) desc_check[r*CPW+d] = desc_check[r*CPW+$urandom_range(d-1)];
          else if (other != r && other_count > 0) desc_check[r*CPW+d] = desc_check[other*CPW+$urandom_range(other_count-1)];
        end
      end

      ERR_VAR_RANGE: begin
        if (sum > 0) begin
          slot_value[r*LANES+$urandom_range(sum-1)] = ($urandom_range(1) && gen_n < (1 << VAR_W)) ?
              $urandom_range((1 << VAR_W) - 1, gen_n) : $urandom_range(16'hffff, 1 << VAR_W);
        end
      end

      ERR_BANK_CONFLICT: begin
        if (sum > 1) begin
          int j = $urandom_range(sum - 1, 1);
          int b = slot_value[r*LANES+$urandom_range(j-1)] % LANES;
          slot_value[r*LANES+j] = b + LANES * $urandom_range((gen_n - 1 - b) / LANES);
        end
      end

      // joins the row to the layer before it, then repeats a variable of that layer, in the slot
      // of the same bank so that no bank conflict comes first
      ERR_LAYER_REPEAT: begin
        if (r > 0 && sum > 0) begin
          int first;
          int other;
          int other_sum;
          layer_end[r-1] = 0;
          first = r - 1;
          while (first > 0 && !layer_end[first-1]) first--;
          other = $urandom_range(1) ? r - 1 : $urandom_range(r - 1, first);
          other_sum = active_slots(other);
          if (other_sum > 0) begin
            int v = slot_value[other*LANES+$urandom_range(other_sum-1)];
            int j = $urandom_range(sum - 1);
            for (int k = 0; k < sum; k++) if (slot_value[r*LANES+k] % LANES == v % LANES) j = k;
            slot_value[r*LANES+j] = v;
          end
        end
      end

      // a few fields of the row at random
      default: begin
        repeat ($urandom_range(3, 1)) begin
          case ($urandom_range(4))
            0: desc_weight[r*CPW+$urandom_range(CPW-1)] = $urandom_range(31);
            1: desc_valid[r*CPW+$urandom_range(CPW-1)] = $urandom_range(1);
            2: desc_check[r*CPW+$urandom_range(CPW-1)] = $urandom_range(1) ? $urandom_range(gen_m) : $urandom_range(16'hffff);
            3: slot_value[r*LANES+$urandom_range(LANES-1)] = $urandom_range(1) ? $urandom_range(gen_n) : $urandom_range(16'hffff);
            default: layer_end[r] = !layer_end[r];
          endcase
        end
      end
    endcase
  endfunction

  // cycles a row takes in the forward pass, one for each descriptor up to its last valid one
  function automatic int row_cycles(int r);
    int cycles = 1;
    for (int d = 0; d < CPW; d++) if (desc_valid[r*CPW+d]) cycles = d + 1;
    return cycles;
  endfunction

  // cycles from the edge that takes start to the edge that takes finish
  function automatic int expected_finish(int w);
    int forward = 0;
    for (int r = 0; r < w; r++) forward += row_cycles(r);
    case (exp_code)
      ERR_NONE: return forward + w + 13;
      ERR_DIMS: return 2;
      ERR_EDGES, ERR_CHECK_MISSING: return forward + 7;
      default: begin
        forward = 0;
        for (int r = 0; r <= exp_row; r++) forward += row_cycles(r);
        return forward + 6;
      end
    endcase
  endfunction

  // stimulus counts
  int commits = 0;
  int resets = 0;
  int codes_seen[byte];
  int late_faults = 0;
  int early_faults = 0;

  task automatic tick();
    @(negedge clk);
  endtask

  task automatic check_result(int w);
    if (finishes != 1) begin
      $error("%0d finishes in one commit", finishes);
      errors++;
      return;
    end
    if (busy !== 1'b0) begin
      $error("busy after the finish");
      errors++;
    end

    if (exp_code == ERR_NONE) begin
      if (got_failed !== 1'b0) begin
        $error("table failed with %h row %0d index %0d, expected to pass", got_err, got_row, got_index);
        errors++;
      end
    end else if (got_failed !== 1'b1 || got_err !== exp_code || got_row !== exp_row[9:0] || got_index !== exp_index[7:0]) begin
      $error("failed %b with %h row %0d index %0d, expected %h row %0d index %0d", got_failed, got_err, got_row,
             got_index, exp_code, exp_row, exp_index);
      errors++;
    end

    if (finish_cycle != expected_finish(w)) begin
      $error("code %h with W %0d row %0d ended %0d cycles after the start, expected %0d", exp_code, w, exp_row,
             finish_cycle, expected_finish(w));
      errors++;
    end
  endtask

  // every flag row of a table that passes, and the rows before the fault of one that fails
  task automatic check_flags(int w);
    int rows;
    case (exp_code)
      ERR_NONE: rows = 2 * w;
      ERR_DIMS: rows = 0;
      ERR_EDGES, ERR_CHECK_MISSING: rows = w;
      default: rows = exp_row;
    endcase
    if (writes.size() != rows) begin
      $error("code %h with W %0d row %0d: %0d flag writes, expected %0d", exp_code, w, exp_row, writes.size(), rows);
      errors++;
      return;
    end

    foreach (writes[k]) begin
      flag_write_t want;
      if (exp_code != ERR_NONE && exp_code != ERR_EDGES && exp_code != ERR_CHECK_MISSING && k >= exp_row) break;
      want = expected_write(k < w, (k < w) ? k : 2 * w - 1 - k);
      if (writes[k] !== want) begin
        $error("flag write %0d is %p, expected %p", k, writes[k], want);
        errors++;
      end
    end
  endtask

  task automatic run_commit(int n, int m, int w, bit cut);
    int limit = 0;
    model(n, m, w);
    finishes = 0;
    writes.delete();

    start_n = n[12:0];
    start_m = m[11:0];
    start_w = w[9:0];
    start = 1'b1;
    start_cycle = cycle;
    tick();
    start = 1'b0;
    start_n = $urandom();
    start_m = $urandom();
    start_w = $urandom();

    // a reset inside the commit, after which the unit must be idle
    if (cut) begin
      repeat ($urandom_range(expected_finish(w) + 2)) tick();
      rst_n = 1'b0;
      repeat ($urandom_range(3, 1)) tick();
      rst_n = 1'b1;
      if (busy !== 1'b0 || flag_wr_en !== 1'b0 || finish !== 1'b0) begin
        $error("busy %b, flag_wr_en %b, finish %b after reset", busy, flag_wr_en, finish);
        errors++;
      end
      resets++;
      tick();
      return;
    end

    while (finishes == 0 && limit < WATCHDOG) begin
      tick();
      limit++;
    end
    tick();
    commits++;
    codes_seen[exp_code]++;
    if (exp_code != ERR_NONE && exp_code != ERR_DIMS && exp_code != ERR_EDGES && exp_code != ERR_CHECK_MISSING) begin
      if (exp_row + TAIL_ROWS >= w) late_faults++;
      else early_faults++;
    end
    check_result(w);
    check_flags(w);
    repeat ($urandom_range(2)) tick();
  endtask

  // directed tables, each row its own layer and checks of weight 1 in banks 0, 1, 2 and so on
  int directed_cases = 0;

  task automatic clear_table(int w);
    for (int r = 0; r < w; r++) begin
      layer_end[r] = 1;
      for (int d = 0; d < CPW; d++) begin
        desc_valid[r*CPW+d]  = 0;
        desc_weight[r*CPW+d] = 0;
        desc_check[r*CPW+d]  = 0;
      end
      for (int j = 0; j < LANES; j++) slot_value[r*LANES+j] = 0;
    end
  endtask

  task automatic put_check(int r, int d, int check);
    desc_valid[r*CPW+d]  = 1;
    desc_weight[r*CPW+d] = 1;
    desc_check[r*CPW+d]  = check;
    slot_value[r*LANES+d] = d;
  endtask

  // the fault and the length of the pass are worked out by hand from the interface
  // specification, apart from the model
  task automatic directed(string what, int n, int m, int w, byte code, int r, int index, int cycles);
    run_commit(n, m, w, 0);
    directed_cases++;
    if (exp_code != code || (code != ERR_NONE && (exp_row != r || exp_index != index))) begin
      $error("%s: model gives %h row %0d index %0d, worked out %h row %0d index %0d", what, exp_code,
             exp_row, exp_index, code, r, index);
      errors++;
    end
    if (finish_cycle != cycles) begin
      $error("%s: pass of %0d cycles, worked out %0d", what, finish_cycle, cycles);
      errors++;
    end
  endtask

  task automatic run_directed();
    int rows;
    int idle;

    // smallest table, and a single idle row
    clear_table(1);
    put_check(0, 0, 0);
    directed("smallest table", 1, 1, 1, ERR_NONE, 0, 0, 1 + 1 + 13);
    clear_table(1);
    directed("one idle row", 1, 1, 1, ERR_CHECK_MISSING, 0, 0, 1 + 7);

    // first repeat inside row 0 with two descriptors behind it, one a repeat too, and a later
    // row that repeats as well
    clear_table(3);
    put_check(0, 0, 0);
    put_check(0, 1, 0);
    put_check(0, 2, 1);
    put_check(0, 3, 1);
    put_check(2, 0, 0);
    directed("repeat inside a row", LANES, 3, 3, ERR_CHECK_REPEAT, 0, 1, 4 + 6);

    // repeat of row 0 in row 2 behind an idle row
    clear_table(3);
    put_check(0, 0, 0);
    put_check(0, 1, 1);
    put_check(2, 0, 2);
    put_check(2, 1, 0);
    directed("repeat across an idle row", LANES, 3, 3, ERR_CHECK_REPEAT, 2, 1, 2 + 1 + 2 + 6);

    // a weight fault after the repeat in the same row comes first
    clear_table(2);
    put_check(0, 0, 0);
    put_check(1, 0, 1);
    put_check(1, 1, 0);
    put_check(1, 2, 2);
    desc_weight[1*CPW+2] = 0;
    directed("repeat and weight fault in one row", LANES, 3, 2, ERR_WEIGHT, 1, 2, 1 + 3 + 6);

    // a range fault in an earlier row comes first
    clear_table(3);
    put_check(0, 0, 0);
    put_check(1, 0, 7);
    put_check(2, 0, 0);
    directed("range fault before a repeat", LANES, 2, 3, ERR_CHECK_RANGE, 1, 0, 1 + 1 + 6);

    // a repeat ranks above a variable range fault of its row
    clear_table(2);
    put_check(0, 0, 0);
    put_check(1, 0, 1);
    put_check(1, 1, 0);
    slot_value[1*LANES+0] = LANES;
    directed("repeat and variable fault in one row", LANES, 2, 2, ERR_CHECK_REPEAT, 1, 1, 1 + 2 + 6);

    // repeat in the last descriptor of a full row
    clear_table(1);
    for (int d = 0; d < CPW - 1; d++) put_check(0, d, d);
    put_check(0, CPW - 1, 0);
    directed("repeat in the last descriptor", LANES, CPW - 1, 1, ERR_CHECK_REPEAT, 0, CPW - 1, CPW + 6);

    // largest table, idle rows first and every check after them, and the same with the last
    // descriptor a repeat
    rows = M_MAX / CPW;
    idle = W_MAX - rows;
    clear_table(W_MAX);
    for (int r = 0; r < rows; r++) begin
      for (int d = 0; d < CPW; d++) put_check(idle + r, d, r * CPW + d);
    end
    directed("largest table", LANES, M_MAX, W_MAX, ERR_NONE, 0, 0, M_MAX + idle + W_MAX + 13);
    desc_check[(W_MAX-1)*CPW+CPW-1] = 0;
    directed("largest table with a repeat", LANES, M_MAX, W_MAX, ERR_CHECK_REPEAT, W_MAX - 1, CPW - 1,
             M_MAX + idle + 6);

    // a reset inside the pass leaves no seen bit behind
    desc_check[(W_MAX-1)*CPW+CPW-1] = M_MAX - 1;
    run_commit(LANES, M_MAX, W_MAX, 1);
    clear_table(2);
    put_check(0, 0, 1);
    put_check(1, 0, 0);
    directed("commit after a reset", LANES, 2, 2, ERR_NONE, 0, 0, 1 + 1 + 2 + 13);
  endtask

  byte row_kinds[] = '{ERR_WEIGHT, ERR_ROW_OVERFLOW, ERR_CHECK_RANGE, ERR_CHECK_REPEAT, ERR_VAR_RANGE,
                       ERR_BANK_CONFLICT, ERR_LAYER_REPEAT, ERR_NONE};

  initial begin
    int seed_value;
    int tables;
    int short_w;
    automatic byte all_codes[] = '{ERR_NONE, ERR_DIMS, ERR_WEIGHT, ERR_ROW_OVERFLOW, ERR_CHECK_RANGE, ERR_CHECK_REPEAT,
                         ERR_VAR_RANGE, ERR_BANK_CONFLICT, ERR_LAYER_REPEAT, ERR_EDGES, ERR_CHECK_MISSING};

    if (!$value$plusargs("SEED=%d", seed_value)) seed_value = 1;
    if (!$value$plusargs("TABLES=%d", tables)) tables = 240;
    process::self().srandom(seed_value);
    short_w = (W_MAX < 24) ? W_MAX : 24;

    repeat (3) tick();
    rst_n = 1'b1;
    tick();

    for (int t = 0; t < tables; t++) begin
      automatic int w = (t % 3 == 0) ? $urandom_range(6, 1) : $urandom_range(short_w, 1);
      automatic int n = ($urandom_range(3) == 0) ? $urandom_range(2 * LANES, 1) : $urandom_range(N_MAX, 1);
      automatic int kind = t % 12;
      passing_table(w, n, 0);

      case (kind)
        0, 1: run_commit(gen_n, gen_m, gen_w, 0);

        // one fault, in the last rows half of the time, sometimes a second one anywhere
        2, 3, 4, 5, 6, 7: begin
          automatic int r = ($urandom_range(1) && w > 1) ? $urandom_range(w - 1, (w > TAIL_ROWS + 2) ? w - TAIL_ROWS - 2 : 0) :
              $urandom_range(w - 1);
          plant(row_kinds[$urandom_range(row_kinds.size() - 1)], r);
          if ($urandom_range(3) == 0) plant(row_kinds[$urandom_range(row_kinds.size() - 1)], $urandom_range(w - 1));
          run_commit(gen_n, gen_m, gen_w, 0);
        end

        8: begin
          case ($urandom_range(2))
            0: run_commit($urandom_range(1) ? 0 : $urandom_range(8191, N_MAX + 1), gen_m, gen_w, 0);
            1: run_commit(gen_n, $urandom_range(1) ? 0 : $urandom_range(4095, M_MAX + 1), gen_w, 0);
            default: run_commit(gen_n, gen_m, $urandom_range(1) ? 0 : $urandom_range(1023, W_MAX + 1), 0);
          endcase
        end

        9: run_commit(gen_n, gen_m + $urandom_range((M_MAX - gen_m < 8) ? M_MAX - gen_m : 8, 1), gen_w, 0);

        10: run_commit(gen_n, gen_m, gen_w, 1);

        // full rows up to E_MAX edges or one row past it
        default: begin
          automatic int rows = E_MAX / LANES + $urandom_range(1);
          if (rows <= W_MAX && rows * LANES / MAX_WEIGHT <= M_MAX) begin
            passing_table(rows, N_MAX, 1);
            run_commit(gen_n, gen_m, gen_w, 0);
          end
        end
      endcase
    end

    run_directed();

    foreach (all_codes[k]) begin
      if (!codes_seen.exists(all_codes[k])) begin
        $error("stimulus gave no commit with code %h", all_codes[k]);
        errors++;
      end
    end
    if (late_faults == 0 || early_faults == 0 || resets == 0) begin
      $error("stimulus missed a case: %0d faults in the last rows, %0d earlier, %0d resets", late_faults,
             early_faults, resets);
      errors++;
    end

    foreach (codes_seen[code]) $display("code %h: %0d commits", code, codes_seen[code]);
    $display("directed tables %0d", directed_cases);
    $display("commits checked %0d, row faults in the last %0d rows %0d, earlier %0d, resets in a commit %0d",
             commits, TAIL_ROWS, late_faults, early_faults, resets);
    if (errors == 0 && commits != 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule

`default_nettype wire
