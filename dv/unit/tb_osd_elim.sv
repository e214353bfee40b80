`default_nettype none
// the unit test list compiles the decoder's file list, so its small-build define is mapped here
`ifdef CHV_SMALL
`ifndef CHV_OSD_SMALL
`define CHV_OSD_SMALL
`endif
`endif
`include "chv_osd_defs.vh"

module tb_osd_elim;

  localparam int N_MAX = `CHV_OSD_N_MAX;
  localparam int M_MAX = `CHV_OSD_M_MAX;
  localparam int E_MAX = `CHV_OSD_E_MAX;
  localparam int C_MAX = `CHV_OSD_C_MAX;
  localparam int R_MAX = `CHV_OSD_R_MAX;
  localparam int VAR_W = `CHV_OSD_VAR_W;
  localparam int COL_W = `CHV_OSD_COL_W;
  localparam int C_W = `CHV_OSD_C_W;
  localparam int R_W = `CHV_OSD_R_W;
  localparam int REL_W = `CHV_OSD_REL_W;
  localparam int CHK_WORDS = `CHV_OSD_CHK_WORDS;
  localparam int CHK_WORD_W = `CHV_OSD_CHK_WORD_W;
  localparam int MAP_WORDS = `CHV_OSD_MAP_WORDS;
  localparam int WEIGHT_MAX = `CHV_OSD_COL_WEIGHT_MAX;

  localparam int KIND_SMALL = 0;
  localparam int KIND_FULL = 1;
  localparam int KIND_OVERFLOW = 2;
  localparam int KIND_DEFICIENT = 3;

  localparam int RES_CONSISTENT = 0;
  localparam int RES_RANDOM = 1;
  localparam int RES_UNCOVERED = 2;
  localparam int RES_ZERO = 3;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic                            build_start = 1'b0;
  logic                            core_abort = 1'b0;
  wire                             clear_done;
  wire                             elim_done;
  wire  [                     1:0] elim_outcome;
  logic [                 C_W-1:0] list_count = '0;
  logic [               M_MAX-1:0] residual = '0;
  wire  [               COL_W-1:0] list_a_index;
  logic [               VAR_W-1:0] list_a_var;
  logic [               REL_W-1:0] list_a_rel;
  wire                             elim_ptr_rd_en;
  wire  [               VAR_W-1:0] elim_ptr_rd_col;
  wire                             elim_chk_rd_en;
  wire  [          CHK_WORD_W-1:0] elim_chk_rd_word;
  logic [                    15:0] ptr_rd_start = '0;
  logic [                    15:0] ptr_rd_end = '0;
  logic [                    63:0] chk_rd_data = '0;
  wire  [                 C_W-1:0] cols_used;
  wire  [                 R_W-1:0] rows_used;
  wire  [                 C_W-1:0] rank;
  wire  [               R_MAX-1:0] col_bits;
  wire                             col_pivot;
  wire  [               R_MAX-1:0] aug_bits;
  wire  [               R_MAX-1:0] row_pivot;
  wire  [         R_MAX*REL_W-1:0] row_rel;
  logic                            cs_rotate = 1'b0;
  logic                            final_rotate = 1'b0;

  always #5 clk = ~clk;

  chv_osd_elim dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .build_start     (build_start),
      .core_abort      (core_abort),
      .clear_done      (clear_done),
      .elim_done       (elim_done),
      .elim_outcome    (elim_outcome),
      .list_count      (list_count),
      .residual        (residual),
      .list_a_index    (list_a_index),
      .list_a_var      (list_a_var),
      .list_a_rel      (list_a_rel),
      .elim_ptr_rd_en  (elim_ptr_rd_en),
      .elim_ptr_rd_col (elim_ptr_rd_col),
      .elim_chk_rd_en  (elim_chk_rd_en),
      .elim_chk_rd_word(elim_chk_rd_word),
      .ptr_rd_start    (ptr_rd_start),
      .ptr_rd_end      (ptr_rd_end),
      .chk_rd_data     (chk_rd_data),
      .cols_used       (cols_used),
      .rows_used       (rows_used),
      .rank            (rank),
      .col_bits        (col_bits),
      .col_pivot       (col_pivot),
      .aug_bits        (aug_bits),
      .row_pivot       (row_pivot),
      .row_rel         (row_rel),
      .cs_rotate       (cs_rotate),
      .final_rotate    (final_rotate)
  );

  // column table and list
  int unsigned            ptr_mem     [N_MAX+1];
  logic        [    63:0] chk_mem     [CHK_WORDS];
  logic        [VAR_W-1:0] list_var   [C_MAX];
  logic        [REL_W-1:0] list_rel   [C_MAX];
  int                     job_n;
  int                     job_m;
  int                     job_c;
  bit          [M_MAX-1:0] job_r;

  always_comb begin
    list_a_var = list_var[list_a_index];
    list_a_rel = list_rel[list_a_index];
  end

  // column-read port, data one cycle after the read and held
  always @(posedge clk) begin
    if (elim_ptr_rd_en) begin
      ptr_rd_start <= 16'(ptr_mem[int'(elim_ptr_rd_col)]);
      ptr_rd_end   <= 16'(ptr_mem[int'(elim_ptr_rd_col)+1]);
    end
    if (elim_chk_rd_en) begin
      chk_rd_data <= chk_mem[elim_chk_rd_word];
    end
  end

  // expected results
  int                     exp_cu;
  int                     exp_rows;
  int                     exp_rank;
  int                     exp_outcome;
  bit          [C_MAX-1:0] exp_array  [R_MAX];
  bit                     exp_aug     [R_MAX];
  bit                     exp_row_piv [R_MAX];
  int                     exp_row_rel [R_MAX];
  bit                     exp_col_piv [C_MAX];
  int                     row_check   [R_MAX];
  int                     build_term;
  int                     elim_term;
  bit                     word_allowed[CHK_WORDS];
  bit                     col_allowed [N_MAX];
  int                     overflow_only_checks[$];
  bit                     later_column_fits;
  int                     ref_row_of  [int];

  int                     errors = 0;

  function automatic int edge_check(int e);
    return int'(chk_mem[e/4][16*(e%4)+:16]);
  endfunction

  function automatic int weight_of(int v);
    return int'(ptr_mem[v+1]) - int'(ptr_mem[v]);
  endfunction

  function automatic int words_of(int v);
    int p = int'(ptr_mem[v]);
    int w = weight_of(v);
    if (w == 0) return 0;
    return (p + w - 1) / 4 - p / 4 + 1;
  endfunction

  // reference build, covered test and elimination
  function automatic void compute_expected();
    int rows = 0;
    bit overflow = 0;
    bit uncovered = 0;

    for (int i = 0; i < R_MAX; i++) begin
      exp_array[i] = '0;
      exp_aug[i] = 0;
      exp_row_piv[i] = 0;
      exp_row_rel[i] = 0;
    end
    for (int k = 0; k < C_MAX; k++) exp_col_piv[k] = 0;
    foreach (word_allowed[a]) word_allowed[a] = 0;
    foreach (col_allowed[j]) col_allowed[j] = 0;
    overflow_only_checks.delete();
    ref_row_of.delete();
    later_column_fits = 0;
    exp_cu = job_c;
    build_term = 12;

    for (int k = 0; k < job_c; k++) begin
      int v = int'(list_var[k]);
      int p = int'(ptr_mem[v]);
      int w = weight_of(v);
      int fresh = 0;

      build_term += 2 * w + words_of(v) + 2;
      col_allowed[v] = 1;
      for (int e = p; e < p + w; e++) begin
        word_allowed[e/4] = 1;
        if (!ref_row_of.exists(edge_check(e))) fresh++;
      end

      if (rows + fresh > R_MAX) begin
        overflow = 1;
        exp_cu = k;
        build_term += WEIGHT_MAX;
        for (int e = p; e < p + w; e++) begin
          if (!ref_row_of.exists(edge_check(e))) overflow_only_checks.push_back(edge_check(e));
        end
        if (k + 1 < job_c) begin
          int u = int'(list_var[k+1]);
          later_column_fits = 1;
          for (int e = int'(ptr_mem[u]); e < int'(ptr_mem[u+1]); e++) begin
            if (!ref_row_of.exists(edge_check(e))) later_column_fits = 0;
          end
        end
        break;
      end

      for (int e = p; e < p + w; e++) begin
        int c = edge_check(e);
        if (!ref_row_of.exists(c)) begin
          ref_row_of[c] = rows;
          row_check[rows] = c;
          rows++;
        end
        exp_array[ref_row_of[c]][k] = 1;
      end
    end
    exp_rows = rows;

    for (int c = 0; c < job_m; c++) begin
      if (job_r[c] && !ref_row_of.exists(c)) uncovered = 1;
    end
    for (int i = 0; i < rows; i++) exp_aug[i] = job_r[row_check[i]];

    // gauss-jordan on the used columns
    exp_rank = 0;
    for (int k = 0; k < exp_cu; k++) begin
      int pivot = -1;
      for (int i = 0; i < rows; i++) begin
        if (!exp_row_piv[i] && exp_array[i][k]) begin
          pivot = i;
          break;
        end
      end
      if (pivot < 0) continue;
      exp_row_piv[pivot] = 1;
      exp_row_rel[pivot] = int'(list_rel[k]);
      exp_col_piv[k] = 1;
      exp_rank++;
      for (int i = 0; i < rows; i++) begin
        if (i != pivot && exp_array[i][k]) begin
          exp_array[i] ^= exp_array[pivot];
          exp_aug[i] ^= exp_aug[pivot];
        end
      end
    end
    elim_term = 2 * exp_cu + 6;

    exp_outcome = `CHV_OSD_ELIM_CONSISTENT;
    if (uncovered) begin
      exp_outcome = `CHV_OSD_ELIM_UNCOVERED;
    end else begin
      for (int i = 0; i < rows; i++) begin
        if (!exp_row_piv[i] && exp_aug[i]) exp_outcome = `CHV_OSD_ELIM_UNSOLVABLE;
      end
    end
  endfunction

  function automatic bit fits_rows(int v);
    for (int e = int'(ptr_mem[v]); e < int'(ptr_mem[v+1]); e++) begin
      if (!ref_row_of.exists(edge_check(e))) return 0;
    end
    return 1;
  endfunction

  // job generation
  int col_checks[N_MAX][$];

  function automatic void pick_checks(int v, int weight, const ref int pool[$]);
    int chosen[int];
    col_checks[v].delete();
    if (weight > pool.size()) weight = pool.size();
    while (col_checks[v].size() < weight) begin
      int c = pool[$urandom_range(pool.size() - 1)];
      if (!chosen.exists(c)) begin
        chosen[c] = 1;
        col_checks[v].push_back(c);
      end
    end
  endfunction

  function automatic int list_weight(int kind);
    int roll = $urandom_range(99);
    if (roll < 8) return 0;
    if (roll < 16) return WEIGHT_MAX;
    case (kind)
      KIND_SMALL: return $urandom_range(6, 1);
      KIND_OVERFLOW: return $urandom_range(WEIGHT_MAX, 4);
      default: return $urandom_range(WEIGHT_MAX, 1);
    endcase
  endfunction

  task automatic make_job(int kind);
    int pool[$];
    int all[$];
    int order[$];
    int edges;
    int base;
    int pool_size;

    case (kind)
      KIND_SMALL: begin
        job_m = $urandom_range((M_MAX < 300) ? M_MAX : 300, 4);
        job_c = $urandom_range(C_MAX / 2);
        pool_size = job_m;
      end
      KIND_FULL: begin
        job_m = $urandom_range(M_MAX, R_MAX);
        job_c = C_MAX;
        pool_size = R_MAX;
      end
      KIND_OVERFLOW: begin
        job_m = $urandom_range(M_MAX, R_MAX + 1);
        job_c = $urandom_range(C_MAX, C_MAX / 2);
        pool_size = R_MAX + $urandom_range(job_m - R_MAX, 1);
      end
      default: begin
        job_m = $urandom_range(M_MAX / 4, 4);
        job_c = $urandom_range(C_MAX, 1);
        pool_size = $urandom_range(24, 2);
        if (pool_size > job_m) pool_size = job_m;
      end
    endcase
    job_n = $urandom_range(N_MAX / 4, (job_c > 8) ? job_c : 8);

    for (int c = 0; c < job_m; c++) all.push_back(c);
    all.shuffle();
    for (int i = 0; i < pool_size; i++) pool.push_back(all[i]);

    // list variables and their reliabilities
    for (int j = 0; j < job_n; j++) order.push_back(j);
    order.shuffle();
    for (int k = 0; k < C_MAX; k++) begin
      list_var[k] = VAR_W'($urandom_range(N_MAX - 1));
      list_rel[k] = REL_W'($urandom());
    end
    for (int k = 0; k < job_c; k++) begin
      list_var[k] = VAR_W'(order[k]);
      list_rel[k] = REL_W'($urandom_range(127));
    end

    // columns, with repeated columns in the deficient kind
    for (int j = 0; j < job_n; j++) pick_checks(j, $urandom_range(2), all);
    for (int k = 0; k < job_c; k++) begin
      int v = order[k];
      if (kind == KIND_DEFICIENT && k > 0 && $urandom_range(3) == 0) begin
        col_checks[v] = col_checks[order[$urandom_range(k-1)]];
      end else begin
        pick_checks(v, list_weight(kind), pool);
      end
    end

    // layout from a random first pointer
    edges = 0;
    for (int j = 0; j < job_n; j++) edges += col_checks[j].size();
    base = $urandom_range((E_MAX - edges < 40) ? E_MAX - edges : 40);
    foreach (chk_mem[a]) chk_mem[a] = {$urandom(), $urandom()};
    ptr_mem[0] = base;
    for (int j = 0; j < job_n; j++) begin
      ptr_mem[j+1] = ptr_mem[j] + col_checks[j].size();
      for (int i = 0; i < col_checks[j].size(); i++) begin
        int e = int'(ptr_mem[j]) + i;
        chk_mem[e/4][16*(e%4)+:16] = 16'(col_checks[j][i]);
      end
    end
    for (int j = job_n + 1; j <= N_MAX; j++) ptr_mem[j] = ptr_mem[job_n];

    // a column that would fit after the overflow column, which the prefix rule leaves out
    job_r = '0;
    compute_expected();
    if (kind == KIND_OVERFLOW && exp_cu + 1 < job_c && !later_column_fits) begin
      for (int m = exp_cu + 2; m < job_c; m++) begin
        if (fits_rows(int'(list_var[m]))) begin
          {list_var[m], list_var[exp_cu+1]} = {list_var[exp_cu+1], list_var[m]};
          {list_rel[m], list_rel[exp_cu+1]} = {list_rel[exp_cu+1], list_rel[m]};
          break;
        end
      end
    end
  endtask

  // residual from the reference's rows
  task automatic make_residual(int mode);
    int touched[$];
    int untouched[$];
    bit is_row[int];

    job_r = '0;
    compute_expected();
    for (int i = 0; i < exp_rows; i++) is_row[row_check[i]] = 1;
    for (int c = 0; c < job_m; c++) begin
      if (is_row.exists(c)) touched.push_back(c);
      else untouched.push_back(c);
    end
    if (mode == RES_UNCOVERED && untouched.size() == 0) mode = RES_CONSISTENT;

    case (mode)
      RES_CONSISTENT, RES_UNCOVERED: begin
        for (int k = 0; k < exp_cu; k++) begin
          if ($urandom_range(1)) begin
            int v = int'(list_var[k]);
            for (int e = int'(ptr_mem[v]); e < int'(ptr_mem[v+1]); e++) job_r[edge_check(e)] ^= 1'b1;
          end
        end
        if (mode == RES_UNCOVERED) begin
          if (overflow_only_checks.size() > 0 && $urandom_range(3) != 0) begin
            job_r[overflow_only_checks[$urandom_range(overflow_only_checks.size() - 1)]] = 1'b1;
          end else begin
            job_r[untouched[$urandom_range(untouched.size() - 1)]] = 1'b1;
          end
        end
      end
      RES_RANDOM: begin
        foreach (touched[i]) job_r[touched[i]] = $urandom_range(1);
      end
      default: ;
    endcase
    compute_expected();
  endtask

  // monitor state
  longint cycle = 0;
  int     since_reset = -1;
  bit     active = 0;
  bit     holding = 0;
  longint start_cycle;
  int     rotations;
  int     done_count = 0;
  int     last_duration;
  int     last_outcome;
  int     held_cycles_checked = 0;
  int     positions_checked = 0;
  int     least_build_margin = 1 << 30;
  int     least_total_margin = 1 << 30;
  int     least_elim_margin = 1 << 30;

  always @(posedge clk) begin
    cycle <= cycle + 1;

    if (!rst_n) begin
      since_reset = -1;
      active = 0;
      holding = 0;
    end else begin
      since_reset++;

      if (clear_done !== (since_reset >= MAP_WORDS)) begin
        $display("ERROR cycle %0d after reset: clear_done %b", since_reset, clear_done);
        errors++;
      end

      // column reads only inside a build, at its visited columns
      if (elim_ptr_rd_en === 1'b1) begin
        if (!active) begin
          $display("ERROR pointer read of column %0d outside a build", elim_ptr_rd_col);
          errors++;
        end else if (elim_ptr_rd_col >= N_MAX || !col_allowed[elim_ptr_rd_col]) begin
          $display("ERROR pointer read of column %0d, not a visited column", elim_ptr_rd_col);
          errors++;
        end
      end else if (elim_ptr_rd_en !== 1'b0) begin
        $display("ERROR elim_ptr_rd_en is %b", elim_ptr_rd_en);
        errors++;
      end
      if (elim_chk_rd_en === 1'b1) begin
        if (!active) begin
          $display("ERROR check word %0d read outside a build", elim_chk_rd_word);
          errors++;
        end else if (!word_allowed[elim_chk_rd_word]) begin
          $display("ERROR check word %0d read, not a word of a visited column", elim_chk_rd_word);
          errors++;
        end
      end else if (elim_chk_rd_en !== 1'b0) begin
        $display("ERROR elim_chk_rd_en is %b", elim_chk_rd_en);
        errors++;
      end

      if (build_start) begin
        active = 1;
        holding = 0;
        start_cycle = cycle;
        rotations = 0;
      end else if (elim_done === 1'b1) begin
        if (!active) begin
          $display("ERROR elim_done without a build");
          errors++;
        end else begin
          check_done();
          active = 0;
          holding = (exp_outcome == `CHV_OSD_ELIM_CONSISTENT);
          last_duration = int'(cycle - start_cycle);
          last_outcome = int'(elim_outcome);
          done_count++;
        end
      end else if (elim_done !== 1'b0) begin
        $display("ERROR elim_done is %b", elim_done);
        errors++;
      end else if (holding) begin
        check_held();
        if (cs_rotate || final_rotate) rotations++;
      end

      if (core_abort) begin
        active = 0;
        holding = 0;
      end
    end
  end

  task automatic check_done();
    int duration = int'(cycle - start_cycle);
    int bound = build_term + ((exp_outcome == `CHV_OSD_ELIM_UNCOVERED) ? 0 : elim_term);

    if (elim_outcome !== 2'(exp_outcome) || cols_used !== C_W'(exp_cu) ||
        rows_used !== R_W'(exp_rows)) begin
      $display("ERROR outcome %0d C_u %0d R %0d, expected %0d, %0d, %0d (C %0d, M %0d)",
               elim_outcome, cols_used, rows_used, exp_outcome, exp_cu, exp_rows, job_c, job_m);
      errors++;
    end
    if (exp_outcome != `CHV_OSD_ELIM_UNCOVERED && rank !== C_W'(exp_rank)) begin
      $display("ERROR rank %0d, expected %0d (C_u %0d, R %0d)", rank, exp_rank, exp_cu, exp_rows);
      errors++;
    end
    if (exp_outcome == `CHV_OSD_ELIM_UNCOVERED) begin
      if (bound - duration < least_build_margin) least_build_margin = bound - duration;
    end else if (bound - duration < least_total_margin) begin
      least_total_margin = bound - duration;
    end
    if (duration > bound) begin
      $display("ERROR build and elimination took %0d cycles, bound %0d (build %0d, elimination %0d)",
               duration, bound, build_term, elim_term);
      errors++;
    end
  endtask

  // reduced array through the rotation
  task automatic check_held();
    int column = (exp_cu + rotations) % C_MAX;
    bit bad = 0;

    for (int i = 0; i < R_MAX; i++) begin
      if (i < exp_rows) begin
        if (aug_bits[i] !== exp_aug[i] || row_pivot[i] !== exp_row_piv[i]) bad = 1;
        if (exp_row_piv[i] && row_rel[i*REL_W+:REL_W] !== REL_W'(exp_row_rel[i])) bad = 1;
        if (column < exp_cu && col_bits[i] !== exp_array[i][column]) bad = 1;
      end else if (row_pivot[i] !== 1'b0) begin
        bad = 1;
      end
    end
    if (column < exp_cu && col_pivot !== exp_col_piv[column]) bad = 1;
    if (bad) begin
      $display("ERROR rotation %0d, column %0d: held array differs (C_u %0d, R %0d, rank %0d)",
               rotations, column, exp_cu, exp_rows, exp_rank);
      for (int i = 0; i < exp_rows && i < R_MAX; i++) begin
        if (aug_bits[i] !== exp_aug[i] || row_pivot[i] !== exp_row_piv[i] ||
            (column < exp_cu && col_bits[i] !== exp_array[i][column]) ||
            (exp_row_piv[i] && row_rel[i*REL_W+:REL_W] !== REL_W'(exp_row_rel[i]))) begin
          $display("  row %0d: bit %b aug %b pivot %b rel %0d, expected %b %b %b %0d", i,
                   col_bits[i], aug_bits[i], row_pivot[i], row_rel[i*REL_W+:REL_W],
                   (column < exp_cu) ? exp_array[i][column] : 1'bx, exp_aug[i], exp_row_piv[i],
                   exp_row_rel[i]);
          break;
        end
      end
      errors++;
    end
    held_cycles_checked++;
    if (column < exp_cu) positions_checked++;
  endtask

  // stimulus
  int hit_overflow = 0;
  int hit_later_fits = 0;
  int hit_uncovered = 0;
  int hit_rollback_uncovered = 0;
  int hit_unsolvable = 0;
  int hit_deficient = 0;
  int hit_full_rank = 0;
  int hit_rows_max = 0;
  int hit_cols_max = 0;
  int hit_weight_zero = 0;
  int hit_weight_max = 0;
  int hit_stale = 0;
  int hit_abort_build = 0;
  int hit_abort_elim = 0;
  int hit_abort_hold = 0;
  int hit_reset_job = 0;
  int hit_elim_pairs = 0;
  int jobs_run = 0;
  int last_failed_rows = -1;

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // other units read the table between builds
  task automatic scramble_port();
    ptr_rd_start = $urandom();
    ptr_rd_end   = $urandom();
    chk_rd_data  = {$urandom(), $urandom()};
  endtask

  task automatic start_build();
    @(negedge clk);
    list_count = C_W'(job_c);
    residual = job_r;
    build_start = 1'b1;
    @(negedge clk);
    build_start = 1'b0;
  endtask

  // runs one build to elim_done, or to an abort or reset at a cycle offset (0 runs it out)
  task automatic run_build(int abort_at, int reset_at, output bit finished);
    int seen = done_count;
    int limit = build_term + elim_term + 200;
    int offset = 0;

    finished = 0;
    start_build();
    while (done_count == seen) begin
      offset++;
      if (abort_at != 0 && offset == abort_at) begin
        core_abort = 1'b1;
        @(negedge clk);
        core_abort = 1'b0;
        check_quiet(4);
        return;
      end
      if (reset_at != 0 && offset == reset_at) begin
        rst_n = 1'b0;
        idle($urandom_range(4, 1));
        rst_n = 1'b1;
        return;
      end
      if (offset > limit) begin
        $display("ERROR no elim_done within %0d cycles of build_start", limit);
        errors++;
        return;
      end
      @(negedge clk);
    end
    finished = 1;
    jobs_run++;
  endtask

  // after an abort the unit must stay silent
  task automatic check_quiet(int cycles);
    repeat (cycles) begin
      if (elim_done !== 1'b0 || elim_ptr_rd_en !== 1'b0 || elim_chk_rd_en !== 1'b0) begin
        $display("ERROR elim_done or a column read after an abort");
        errors++;
      end
      @(negedge clk);
    end
  endtask

  // capture pass, then the final-check pass with pauses, residual toggled meanwhile
  task automatic rotate_all(bit abort_inside);
    int abort_at = abort_inside ? $urandom_range(2 * C_MAX, 1) : 0;
    int count = 0;

    idle($urandom_range(2, 0));
    for (int t = 0; t < C_MAX; t++) begin
      cs_rotate = 1'b1;
      if (++count == abort_at) core_abort = 1'b1;
      @(negedge clk);
      core_abort = 1'b0;
      if (count == abort_at) begin
        cs_rotate = 1'b0;
        hit_abort_hold++;
        return;
      end
    end
    cs_rotate = 1'b0;
    idle($urandom_range(20, 2));
    for (int t = 0; t < C_MAX; t++) begin
      while ($urandom_range(4) == 0) begin
        final_rotate = 1'b0;
        @(negedge clk);
      end
      final_rotate = 1'b1;
      residual[$urandom_range(M_MAX - 1)] ^= 1'b1;
      if (++count == abort_at) core_abort = 1'b1;
      @(negedge clk);
      core_abort = 1'b0;
      if (count == abort_at) begin
        final_rotate = 1'b0;
        hit_abort_hold++;
        return;
      end
    end
    final_rotate = 1'b0;
    idle(2);
    holding = 0;
  endtask

  task automatic gap();
    idle($urandom_range(12, 4));
    scramble_port();
    idle($urandom_range(12, 4));
  endtask

  task automatic count_job();
    bit weight_zero = 0;
    bit weight_max = 0;
    for (int k = 0; k <= exp_cu && k < job_c; k++) begin
      if (weight_of(int'(list_var[k])) == 0) weight_zero = 1;
      if (weight_of(int'(list_var[k])) == WEIGHT_MAX) weight_max = 1;
    end
    hit_weight_zero += weight_zero;
    hit_weight_max += weight_max;
    if (exp_cu < job_c) hit_overflow++;
    if (later_column_fits) hit_later_fits++;
    if (exp_rows == R_MAX) hit_rows_max++;
    if (exp_cu == C_MAX) hit_cols_max++;
    case (exp_outcome)
      `CHV_OSD_ELIM_UNCOVERED: begin
        hit_uncovered++;
        foreach (overflow_only_checks[i]) begin
          if (job_r[overflow_only_checks[i]]) begin
            hit_rollback_uncovered++;
            break;
          end
        end
      end
      `CHV_OSD_ELIM_UNSOLVABLE: hit_unsolvable++;
      default: ;
    endcase
    if (exp_outcome != `CHV_OSD_ELIM_UNCOVERED && exp_cu > 0) begin
      if (exp_rank < exp_cu) hit_deficient++;
      else hit_full_rank++;
    end
    if (last_failed_rows > exp_rows) hit_stale++;
    last_failed_rows = (exp_outcome != `CHV_OSD_ELIM_CONSISTENT) ? exp_rows : -1;
  endtask

  // one job, run out and rotated
  task automatic plain_job(bit abort_in_hold);
    bit finished;
    run_build(0, 0, finished);
    if (finished) begin
      count_job();
      if (exp_outcome == `CHV_OSD_ELIM_CONSISTENT) rotate_all(abort_in_hold);
    end
    gap();
  endtask

  // the same build with an uncovered residual, then as made, then aborted or reset inside
  task automatic paired_job();
    bit [M_MAX-1:0] kept = job_r;
    bit finished;
    int build_cycles;
    int full_cycles;
    int abort_at;

    make_residual(RES_UNCOVERED);
    if (exp_outcome != `CHV_OSD_ELIM_UNCOVERED) begin
      job_r = kept;
      compute_expected();
      plain_job(0);
      return;
    end
    run_build(0, 0, finished);
    if (!finished) return;
    count_job();
    build_cycles = last_duration;
    gap();

    job_r = kept;
    compute_expected();
    run_build(0, 0, finished);
    if (!finished) return;
    count_job();
    full_cycles = last_duration;
    if (exp_outcome != `CHV_OSD_ELIM_UNCOVERED) begin
      hit_elim_pairs++;
      if (elim_term - (full_cycles - build_cycles) < least_elim_margin) begin
        least_elim_margin = elim_term - (full_cycles - build_cycles);
      end
      if (full_cycles - build_cycles > elim_term) begin
        $display("ERROR elimination took %0d cycles after a build of %0d, bound %0d (C_u %0d)",
                 full_cycles - build_cycles, build_cycles, elim_term, exp_cu);
        errors++;
      end
    end
    if (exp_outcome == `CHV_OSD_ELIM_CONSISTENT) rotate_all(0);
    gap();

    // abort in the build, then in the elimination, then the job again
    if (build_cycles > 4) begin
      abort_at = $urandom_range(build_cycles - 3, 1);
      run_build(abort_at, 0, finished);
      hit_abort_build++;
      gap();
    end
    if (full_cycles - build_cycles >= 2) begin
      abort_at = $urandom_range(full_cycles - 1, build_cycles + 1);
      run_build(abort_at, 0, finished);
      hit_abort_elim++;
      gap();
    end
    if ($urandom_range(3) == 0) begin
      run_build(0, $urandom_range(full_cycles - 1, 1), finished);
      hit_reset_job++;
      wait_clear();
    end
    plain_job($urandom_range(3) == 0);
  endtask

  task automatic wait_clear();
    int waited = 0;
    @(negedge clk);
    while (clear_done !== 1'b1 && waited < MAP_WORDS + 8) begin
      @(negedge clk);
      waited++;
    end
    scramble_port();
    idle($urandom_range(3, 0));
  endtask

  int jobs = 150;
  int seed = 0;

  initial begin
    int kind;
    int mode;

    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("JOBS=%d", jobs));
    $display("tb_osd_elim: seed %0d, C_MAX %0d, R_MAX %0d, M_MAX %0d, %0d jobs", seed, C_MAX, R_MAX,
             M_MAX, jobs);

    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    wait_clear();

    for (int job = 0; job < jobs; job++) begin
      // a small job follows a failed one, so its stale rows lie above the new rows used
      if (last_failed_rows > 0 && $urandom_range(1)) kind = ($urandom_range(1)) ? KIND_SMALL : KIND_DEFICIENT;
      else kind = $urandom_range(3);
      mode = $urandom_range(4);
      if (mode == 4) mode = RES_UNCOVERED;
      make_job(kind);
      make_residual((mode == RES_ZERO && $urandom_range(2) != 0) ? RES_CONSISTENT : mode);
      if ($urandom_range(2) == 0) paired_job();
      else plain_job($urandom_range(7) == 0);
    end

    // a build straight after a reset that cut a job
    make_job(KIND_OVERFLOW);
    make_residual(RES_CONSISTENT);
    start_build();
    idle($urandom_range(40, 5));
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    hit_reset_job++;

    // a second reset inside the map clear restarts it
    idle($urandom_range(MAP_WORDS - 2, 1));
    rst_n = 1'b0;
    idle(1);
    rst_n = 1'b1;
    wait_clear();
    make_job(KIND_FULL);
    make_residual(RES_CONSISTENT);
    plain_job(0);

    $display("jobs %0d, held cycles checked %0d, array positions %0d", jobs_run, held_cycles_checked,
             positions_checked);
    $display("least cycles left under the bound: build %0d, build and elimination %0d, elimination %0d",
             least_build_margin, least_total_margin, least_elim_margin);
    $display("overflow %0d (a later column fits %0d), uncovered %0d (by the overflow column %0d), unsolvable %0d",
             hit_overflow, hit_later_fits, hit_uncovered, hit_rollback_uncovered, hit_unsolvable);
    $display("rank deficient %0d, full rank %0d, R_MAX rows %0d, C_MAX columns %0d, weight 0 %0d, weight 16 %0d",
             hit_deficient, hit_full_rank, hit_rows_max, hit_cols_max, hit_weight_zero, hit_weight_max);
    $display("fewer rows after a failure %0d, elimination pairs %0d, aborts in build %0d, elimination %0d, hold %0d, resets %0d",
             hit_stale, hit_elim_pairs, hit_abort_build, hit_abort_elim, hit_abort_hold, hit_reset_job);

    if (hit_overflow == 0 || hit_uncovered == 0 || hit_unsolvable == 0 || hit_deficient == 0 ||
        hit_full_rank == 0 || hit_rows_max == 0 || hit_cols_max == 0 || hit_weight_zero == 0 ||
        hit_weight_max == 0 || hit_stale == 0 || hit_elim_pairs == 0 || hit_abort_build == 0 ||
        hit_abort_elim == 0 || hit_reset_job == 0 || hit_rollback_uncovered == 0 ||
        hit_later_fits == 0 || positions_checked == 0) begin
      $display("ERROR stimulus missed a case");
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  bind chv_osd_elim chv_osd_elim_sva u_elim_sva (.*);

endmodule

`default_nettype wire
