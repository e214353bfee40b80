class osd_settings;
  int threshold = 127;
  int column_limit = C_MAX;
  int lambda = 0;

  function bit [31:0] word();
    return {11'd0, lambda[4:0], column_limit[7:0], 1'b0, threshold[6:0]};
  endfunction

  function void set_word(bit [31:0] value);
    threshold = value[6:0];
    column_limit = value[15:8];
    lambda = value[20:16];
  endfunction

  function osd_settings copy();
    copy = new();
    copy.threshold = threshold;
    copy.column_limit = column_limit;
    copy.lambda = lambda;
  endfunction
endclass

// table memory image, dimensions and commit outcome
class osd_table;
  int n, m, e;
  int state = TABLE_NONE;
  int error_code;
  int error_loc;
  bit [15:0] ptr[PTR_ENTRIES];
  bit [15:0] chk[E_MAX];

  function osd_table copy();
    copy = new();
    copy.n = n;
    copy.m = m;
    copy.e = e;
    copy.state = state;
    copy.error_code = error_code;
    copy.error_loc = error_loc;
    copy.ptr = ptr;
    copy.chk = chk;
  endfunction

  function int weight(int j);
    return int'(ptr[j+1]) - int'(ptr[j]);
  endfunction

  function int words(int j);
    int p = ptr[j];
    int w = weight(j);
    if (w <= 0) return 0;
    return (p + w - 1) / 4 - p / 4 + 1;
  endfunction

  // dimension checks, then the column pass
  function void commit(int table_n, int table_m, int table_e);
    n = table_n;
    m = table_m;
    e = table_e;
    error_code = 0;
    error_loc = 0;
    state = TABLE_FAILED;
    if (n < 1 || n > N_MAX) begin
      error_code = ERR_N_RANGE;
      return;
    end
    if (m < 1 || m > M_MAX) begin
      error_code = ERR_M_RANGE;
      return;
    end
    if (e > E_MAX) begin
      error_code = ERR_E_RANGE;
      return;
    end
    for (int j = 0; j < n; j++) begin
      int first = ptr[j];
      int last = ptr[j+1];
      error_loc = j;
      if (last < first) begin
        error_code = ERR_POINTER_ORDER;
        return;
      end
      if (last > e) begin
        error_code = ERR_POINTER_END;
        return;
      end
      if (last - first > WEIGHT_MAX) begin
        error_code = ERR_WEIGHT;
        return;
      end
      for (int k = first; k < last; k++) begin
        if (chk[k] >= m) begin
          error_code = ERR_CHECK_RANGE;
          return;
        end
        for (int i = first; i < k; i++)
          if (chk[i] == chk[k]) begin
            error_code = ERR_CHECK_REPEAT;
            return;
          end
      end
    end
    error_loc = n;
    if (ptr[n] != e) begin
      error_code = ERR_POINTER_END;
      return;
    end
    error_loc = 0;
    state = TABLE_COMMITTED;
  endfunction

  function int syndrome_beats();
    return (m + 63) / 64;
  endfunction

  function int soft_beats();
    return (n + 7) / 8;
  endfunction

  function int job_beats();
    return syndrome_beats() + soft_beats();
  endfunction
endclass

class osd_job;
  bit [7:0] tag;
  bit [63:0] beats[$];
  bit [7:0] users[$];
  osd_settings settings;
  osd_table table_state;

  function int length();
    return beats.size();
  endfunction
endclass

class osd_result;
  int status;
  int error_code;
  int candidate;
  int cost;
  int columns_used;
  int rank;
  int rows;
  int list_length;
  int candidates;
  int eligible;
  int order;
  bit [7:0] tag;
  bit has_correction;
  bit [63:0] correction[$];
  int bound;
  // hard decision and final-check inputs for the scoreboard
  bit [63:0] hard[$];

  function bit [63:0] header0();
    header0 = 0;
    header0[7:0] = tag;
    header0[11:8] = status[3:0];
    header0[12] = has_correction;
    header0[23:16] = error_code[7:0];
    header0[31:24] = candidate[7:0];
    header0[47:32] = cost[15:0];
    header0[55:48] = columns_used[7:0];
    header0[63:56] = rank[7:0];
  endfunction

  function bit [63:0] header1();
    header1 = 0;
    header1[15:0] = rows[15:0];
    header1[23:16] = list_length[7:0];
    header1[31:24] = candidates[7:0];
    header1[47:32] = eligible[15:0];
    header1[55:48] = order[7:0];
  endfunction

  function int beats();
    return 2 + (has_correction ? correction.size() : 0);
  endfunction

  function string show();
    return $sformatf("tag %0d status %0d err 0x%02h cand %0d cost %0d Cu %0d rank %0d R %0d C %0d K %0d elig %0d L %0d B %0d",
                     tag, status, error_code, candidate, cost, columns_used, rank, rows, list_length,
                     candidates, eligible, order, bound);
  endfunction
endclass

class osd_model;
  typedef bit [C_MAX-1:0] row_t;

  // what each job reached, for coverage
  bit overflow;
  int deficiency;
  int chosen_kind;
  bit tied;

  static function osd_result aborted(bit [7:0] tag);
    aborted = new();
    aborted.tag = tag;
    aborted.status = ST_ABORTED;
  endfunction

  function osd_result run(osd_job job);
    osd_table t = job.table_state;
    osd_result res = new();
    int n, m, sb, vb, cb;
    bit syndrome[];
    bit hard[];
    int rel[];
    bit residual[];
    int list[$];
    int count[128];
    int row_of_check[];
    int row_check[$];
    int cu, r_count;
    row_t rows[];
    bit aug[];
    int pivot_row[];
    int free_cols[$];
    int rank;
    int lambda, order, k_count;
    int best_cost, best_cand;
    bit best_x[];
    int fixed_terms;

    res.tag = job.tag;
    overflow = 0;
    deficiency = 0;
    chosen_kind = 0;
    tied = 0;

    // rejection
    if (t.state != TABLE_COMMITTED) begin
      res.status = ST_REJECTED;
      res.error_code = (t.state == TABLE_FAILED) ? t.error_code : ERR_NOT_COMMITTED;
    end else if (job.settings.column_limit == 0 || job.settings.column_limit > C_MAX ||
                 job.settings.lambda > LAMBDA_MAX) begin
      res.status = ST_REJECTED;
      res.error_code = ERR_SETTINGS;
    end else if (job.length() < t.job_beats()) begin
      res.status = ST_REJECTED;
      res.error_code = ERR_SHORT;
    end else if (job.length() > t.job_beats()) begin
      res.status = ST_REJECTED;
      res.error_code = ERR_LONG;
    end
    if (res.status == ST_REJECTED) begin
      res.bound = 8;
      return res;
    end

    n = t.n;
    m = t.m;
    sb = t.syndrome_beats();
    vb = t.soft_beats();
    cb = (n + 63) / 64;

    // unpack, pad ignored
    syndrome = new[m];
    for (int c = 0; c < m; c++) syndrome[c] = job.beats[c/64][c%64];
    hard = new[n];
    rel = new[n];
    for (int j = 0; j < n; j++) begin
      bit [7:0] raw = job.beats[sb + j/8][8*(j%8) +: 8];
      int value = $signed(raw);
      hard[j] = value < 0;
      rel[j] = value < 0 ? -value : value;
      if (rel[j] > 127) rel[j] = 127;
    end

    for (int b = 0; b < cb; b++) res.hard.push_back(64'd0);
    for (int j = 0; j < n; j++) res.hard[j/64][j%64] = hard[j];

    // residual r = s + H h
    residual = new[m];
    foreach (syndrome[c]) residual[c] = syndrome[c];
    for (int j = 0; j < n; j++)
      if (hard[j])
        for (int k = t.ptr[j]; k < t.ptr[j+1]; k++) residual[t.chk[k]] ^= 1'b1;

    // ordered list by reliability then index
    foreach (count[i]) count[i] = 0;
    for (int j = 0; j < n; j++)
      if (rel[j] <= job.settings.threshold) count[rel[j]]++;
    for (int level = 0; level < 128; level++)
      if (count[level] > 0)
        for (int j = 0; j < n; j++)
          if (rel[j] == level) list.push_back(j);
    res.eligible = list.size();
    res.list_length = list.size() < job.settings.column_limit ? list.size() : job.settings.column_limit;
    while (list.size() > res.list_length) void'(list.pop_back());

    // rows in order of first appearance
    row_of_check = new[m];
    foreach (row_of_check[c]) row_of_check[c] = -1;
    cu = 0;
    for (int k = 0; k < list.size(); k++) begin
      int j = list[k];
      int added = 0;
      for (int e = t.ptr[j]; e < t.ptr[j+1]; e++)
        if (row_of_check[t.chk[e]] < 0) begin
          bit seen = 0;
          for (int i = t.ptr[j]; i < e; i++) if (t.chk[i] == t.chk[e]) seen = 1;
          if (!seen) added++;
        end
      if (row_check.size() + added > R_MAX) break;
      for (int e = t.ptr[j]; e < t.ptr[j+1]; e++)
        if (row_of_check[t.chk[e]] < 0) begin
          row_of_check[t.chk[e]] = row_check.size();
          row_check.push_back(t.chk[e]);
        end
      cu++;
    end
    r_count = row_check.size();
    overflow = cu < list.size();
    res.columns_used = cu;
    res.rows = r_count;

    fixed_terms = 4 + (cb + 8) + (vb + 32) + (cb + 6) + 12;
    for (int j = 0; j < n; j++) if (hard[j]) fixed_terms += t.words(j) + 1;
    for (int k = 0; k < cu + (overflow ? 1 : 0); k++) begin
      int j = list[k];
      fixed_terms += 2 * t.weight(j) + t.words(j) + 2;
    end
    if (overflow) fixed_terms += WEIGHT_MAX;

    res.has_correction = 1;
    for (int b = 0; b < cb; b++) res.correction.push_back(res.hard[b]);

    // uncovered
    for (int c = 0; c < m; c++)
      if (residual[c] && row_of_check[c] < 0) begin
        res.status = ST_UNCOVERED;
        res.bound = fixed_terms;
        return res;
      end

    // Gauss-Jordan
    rows = new[r_count];
    aug = new[r_count];
    foreach (rows[i]) begin
      rows[i] = '0;
      aug[i] = residual[row_check[i]];
    end
    for (int k = 0; k < cu; k++) begin
      int j = list[k];
      for (int e = t.ptr[j]; e < t.ptr[j+1]; e++) rows[row_of_check[t.chk[e]]][k] = 1'b1;
    end
    pivot_row = new[cu];
    rank = 0;
    begin
      bit has_pivot[] = new[r_count];
      for (int k = 0; k < cu; k++) begin
        pivot_row[k] = -1;
        for (int i = 0; i < r_count; i++)
          if (!has_pivot[i] && rows[i][k]) begin
            pivot_row[k] = i;
            break;
          end
        if (pivot_row[k] < 0) begin
          free_cols.push_back(k);
          continue;
        end
        has_pivot[pivot_row[k]] = 1;
        rank++;
        for (int i = 0; i < r_count; i++)
          if (i != pivot_row[k] && rows[i][k]) begin
            rows[i] ^= rows[pivot_row[k]];
            aug[i] ^= aug[pivot_row[k]];
          end
      end
      res.rank = rank;
      deficiency = cu - rank;
      fixed_terms += 2 * cu + 6;
      for (int i = 0; i < r_count; i++)
        if (!has_pivot[i] && aug[i]) begin
          res.status = ST_UNSOLVABLE;
          res.bound = fixed_terms;
          return res;
        end
    end

    // candidates
    lambda = job.settings.lambda;
    order = free_cols.size() < lambda ? free_cols.size() : lambda;
    k_count = 1 + order + order * (order - 1) / 2;
    best_cost = -1;
    best_cand = 0;
    begin
      int first_of[$];
      int second_of[$];
      first_of.push_back(-1);
      second_of.push_back(-1);
      for (int i = 0; i < order; i++) begin
        first_of.push_back(i);
        second_of.push_back(-1);
      end
      for (int i = 0; i < order; i++)
        for (int j = i + 1; j < order; j++) begin
          first_of.push_back(i);
          second_of.push_back(j);
        end
      for (int number = 0; number < first_of.size(); number++) begin
        row_t flip = '0;
        bit x[] = new[cu];
        int cost = 0;
        if (first_of[number] >= 0) flip[free_cols[first_of[number]]] = 1'b1;
        if (second_of[number] >= 0) flip[free_cols[second_of[number]]] = 1'b1;
        for (int k = 0; k < cu; k++)
          x[k] = (pivot_row[k] >= 0) ? aug[pivot_row[k]] ^ (^(rows[pivot_row[k]] & flip)) : flip[k];
        for (int k = 0; k < cu; k++) if (x[k]) cost += rel[list[k]];
        if (best_cost < 0 || cost < best_cost) begin
          best_cost = cost;
          best_cand = number;
          best_x = x;
          tied = 0;
        end else if (cost == best_cost) tied = 1;
      end
    end
    res.candidate = best_cand;
    res.cost = best_cost;
    res.candidates = k_count;
    res.order = order;
    chosen_kind = best_cand == 0 ? 0 : (best_cand <= order ? 1 : 2);
    fixed_terms += C_MAX + k_count + 16 + C_MAX + 16;
    for (int k = 0; k < cu; k++)
      if (best_x[k]) begin
        int j = list[k];
        res.correction[j/64][j%64] ^= 1'b1;
        fixed_terms += t.words(j) + 2;
      end
    res.status = ST_SUCCESS;
    res.bound = fixed_terms;
    return res;
  endfunction
endclass
