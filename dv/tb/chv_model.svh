class chv_offer;
  int variable;
  int count;
  int key;
  int row;

  function new(int variable, int count, int key, int row = 0);
    this.variable = variable;
    this.count = count;
    this.key = key;
    this.row = row;
  endfunction

  // ranking order: count, then key, then lower index
  function bit beats(chv_offer other);
    if (count != other.count) return count > other.count;
    if (key != other.key) return key > other.key;
    return variable < other.variable;
  endfunction
endclass

class chv_snapshot;
  int post[];
  int min1n[];
  int min2n[];
  int pos[];
  bit sign[];
  int u;
  int cands[$];
  int next;
  int pushed_by;
  int sweep;
endclass

class chv_model;
  chv_code code;

  // job state
  int prior[];
  bit synd[];
  int post[];
  bit hard[];
  bit [7:0] hist[];
  bit touch[];
  int min1n[];
  int min2n[];
  int pos[];
  bit sign[];
  bit [15:0] lfsr;
  bit forced[int];

  // last sweep
  int sweep_u;
  int sweep_x;
  int sweep_late;
  int sweep_fast;
  chv_offer offers[$];
  chv_offer all_offers[$];
  int late_vars[$];
  int cands[$];

  // statistics for coverage and targets
  int total_late;
  int total_slots;
  int total_sweeps;
  int strong_row_max;
  static bit trace;

  function new(chv_code code);
    this.code = code;
  endfunction

  static function int sat6(int x);
    return chv_sat6(x);
  endfunction

  static function int sat8(int x);
    return chv_sat8(x);
  endfunction

  static function int norm(int code, int magnitude);
    return chv_normalize(code, magnitude);
  endfunction

  static function bit [15:0] lfsr_step(bit [15:0] s);
    return chv_lfsr_next(s);
  endfunction

  static function int prior_value(byte unsigned raw);
    return chv_prior_value(raw[5:0]);
  endfunction

  static function int popcount(bit [7:0] bits, int window);
    return chv_window_count(bits, window);
  endfunction

  // one check-node update, steps 1 to 6, for unit testbenches
  static function void check_update(input int weight, input int p_in[MAX_WEIGHT], input bit first,
                                    input int min1n_in, input int min2n_in, input int pos_in,
                                    input bit sign_in[MAX_WEIGHT], input bit synd_bit, input int norm_code,
                                    output int p_out[MAX_WEIGHT], output int min1n_out,
                                    output int min2n_out, output int pos_out,
                                    output bit sign_out[MAX_WEIGHT], output bit fast_parity);
    int q[MAX_WEIGHT];
    int mag[MAX_WEIGHT];
    bit neg[MAX_WEIGHT];
    int min1 = MSG_MAX + 1;
    int min2 = MSG_MAX;
    int position = 0;
    bit s_all = synd_bit;

    for (int j = 0; j < MAX_WEIGHT; j++) begin
      p_out[j] = p_in[j];
      sign_out[j] = 0;
    end

    for (int j = 0; j < weight; j++) begin
      int r_old = 0;
      int m_j;
      if (!first) begin
        r_old = (j == pos_in) ? min2n_in : min1n_in;
        if (sign_in[j]) r_old = -r_old;
      end
      q[j] = p_in[j] - r_old;
      m_j = sat6(q[j]);
      neg[j] = m_j < 0;
      mag[j] = m_j < 0 ? -m_j : m_j;
      s_all ^= neg[j];
      if (mag[j] < min1) begin
        min1 = mag[j];
        position = j;
      end
    end

    for (int j = 0; j < weight; j++) if (j != position && mag[j] < min2) min2 = mag[j];

    min1n_out = norm(norm_code, min1);
    min2n_out = norm(norm_code, min2);
    pos_out = position;
    fast_parity = synd_bit;
    for (int j = 0; j < weight; j++) begin
      int r_new = (j == position) ? min2n_out : min1n_out;
      sign_out[j] = s_all ^ neg[j];
      if (sign_out[j]) r_new = -r_new;
      p_out[j] = sat8(q[j] + r_new);
      fast_parity ^= p_out[j] < 0;
    end
  endfunction

  function void start_job(chv_job job, int job_prior[], bit job_synd[]);
    int n = code.n;
    prior = job_prior;
    synd = job_synd;
    post = new[n];
    hard = new[n];
    hist = new[n];
    touch = new[n];
    for (int v = 0; v < n; v++) begin
      post[v] = prior[v];
      hard[v] = prior[v] < 0;
      hist[v] = 0;
      touch[v] = 0;
    end
    min1n = new[code.m];
    min2n = new[code.m];
    pos = new[code.m];
    sign = new[code.w * LANES];
    foreach (min1n[c]) begin
      min1n[c] = 0;
      min2n[c] = 0;
      pos[c] = 0;
    end
    foreach (sign[i]) sign[i] = 0;
    lfsr = job.seed == 0 ? 16'd1 : job.seed;
    forced.delete();
    strong_row_max = 0;
  endfunction

  // one sweep over rows 0 to W-1
  function void sweep(bit first, int norm_code, int window, bit want_offers);
    int p_in[MAX_WEIGHT];
    int p_out[MAX_WEIGHT];
    bit s_in[MAX_WEIGHT];
    bit s_out[MAX_WEIGHT];
    sweep_u = 0;
    sweep_x = 0;
    sweep_late = 0;
    sweep_fast = 0;
    offers.delete();
    late_vars.delete();

    for (int r = 0; r < code.w; r++) begin
      bit [15:0] key_base = lfsr;
      for (int d = 0; d < code.row_checks[r]; d++) begin
        int c = code.desc_check[r * CPW + d];
        int weight = code.desc_weight[r * CPW + d];
        int start = code.desc_start[r * CPW + d];
        bit exact = synd[c];
        bit fast;
        int new1;
        int new2;
        int new_pos;

        for (int j = 0; j < MAX_WEIGHT; j++) begin
          p_in[j] = 0;
          s_in[j] = 0;
        end
        for (int j = 0; j < weight; j++) begin
          int v = code.slot[r * LANES + start + j];
          p_in[j] = post[v];
          s_in[j] = sign[r * LANES + start + j];
          exact ^= hard[v];
        end

        check_update(weight, p_in, first, min1n[c], min2n[c], pos[c], s_in, synd[c], norm_code,
                     p_out, new1, new2, new_pos, s_out, fast);
        min1n[c] = new1;
        min2n[c] = new2;
        pos[c] = new_pos;
        sweep_fast += fast;
        sweep_x += exact;

        for (int j = 0; j < weight; j++) begin
          int index = r * LANES + start + j;
          int v = code.slot[index];
          bit hd_old = p_in[j] < 0;
          bit hd_new = p_out[j] < 0;
          bit late = !code.first_occ[index] && hd_new != hd_old;
          sign[index] = s_out[j];
          post[v] = p_out[j];
          sweep_late += late;
          if (late) late_vars.push_back(v);
          touch[v] = (code.first_occ[index] ? 1'b0 : touch[v]) | fast | late;
          if (code.last_occ[index]) begin
            hist[v] = {hist[v][6:0], hd_new ^ hard[v]};
            hard[v] = hd_new;
            if (want_offers && touch[v] && !forced.exists(v)) begin
              bit [15:0] key = key_base ^ 16'((start + j) * 16'h9E37);
              chv_offer offer = new(v, popcount(hist[v], window), int'(key), r);
              offers.push_back(offer);
            end
          end
        end
      end
      total_slots += code.row_active[r];
      lfsr = lfsr_step(lfsr);
    end

    sweep_u = sweep_fast + sweep_late;
    all_offers = offers;
    total_late += sweep_late;
    total_sweeps++;
  endfunction

  // best K offers of the last sweep
  function void rank_offers(int k);
    int row_strong[int];
    cands.delete();
    for (int i = 0; i < k && offers.size() > 0; i++) begin
      int best = 0;
      for (int j = 1; j < offers.size(); j++) if (offers[j].beats(offers[best])) best = j;
      cands.push_back(offers[best].variable);
      if (offers[best].count >= 6) begin
        row_strong[offers[best].row] = row_strong.exists(offers[best].row) ? row_strong[offers[best].row] + 1 : 1;
        if (row_strong[offers[best].row] > strong_row_max) strong_row_max = row_strong[offers[best].row];
      end
      offers.delete(best);
    end
  endfunction

  function chv_snapshot save(int u);
    chv_snapshot snap = new();
    snap.post = post;
    snap.min1n = min1n;
    snap.min2n = min2n;
    snap.pos = pos;
    snap.sign = sign;
    snap.u = u;
    snap.cands = cands;
    snap.next = 0;
    snap.pushed_by = -1;
    return snap;
  endfunction

  function void restore(chv_snapshot snap);
    post = snap.post;
    min1n = snap.min1n;
    min2n = snap.min2n;
    pos = snap.pos;
    sign = snap.sign;
  endfunction

  // decode one job whose syndrome has arrived; abort_after > 0 ends it at that sweep
  function chv_result decode(chv_job job, int job_prior[], bit job_synd[], int abort_after = 0);
    chv_result res = new();
    bit best[];
    bit previous[];
    bit search = job.search_on();
    int min_u = 32'h7fffffff;
    int k = 0;
    bit previous_plain = 0;
    bit done = 0;
    chv_snapshot levels[$];
    chv_snapshot level0;

    res.tag = job.tag;
    res.err = ERR_NONE;
    res.trials = 0;
    res.parity_pass = 0;
    start_job(job, job_prior, job_synd);
    best = hard;

    // plain BP
    for (int it = 1; it <= job.max_iter && !done; it++) begin
      previous = hard;
      k++;
      sweep(k == 1, job.norm, job.window, search);
      if (k > 1 && sweep_x == 0) begin
        finish_success(res, previous, previous_plain ? k - 1 : job.max_iter, k, job);
        return res;
      end
      if (sweep_u == 0) begin
        finish_success(res, hard, k, k, job);
        return res;
      end
      if (sweep_u < min_u) begin
        min_u = sweep_u;
        best = hard;
        if (search) begin
          rank_offers(job.k);
          level0 = save(sweep_u);
          level0.sweep = k;
          res.first_cands = cands;
          res.first_sweep = k;
          res.first_late = late_vars;
          res.first_fast = sweep_fast;
          res.first_satisfied = code.satisfies(hard, synd);
        end
      end
      previous_plain = 1;
      if (abort_after == k) begin
        finish_abort(res, best, min_u, k, k, job);
        return res;
      end
    end

    // backtracking search
    if (search && level0 != null && level0.cands.size() > 0) begin
      levels.push_back(level0);
      while (1) begin
        chv_snapshot level;
        chv_snapshot trial_best = null;
        int trial_min;
        int variable;
        int f;

        while (levels.size() > 0 && levels[$].next >= levels[$].cands.size()) void'(levels.pop_back());
        if (levels.size() == 0 || res.trials >= job.budget) break;

        level = levels[$];
        variable = level.cands[level.next];
        level.next++;
        res.trials++;
        if (trace)
          $display("model trial %0d: level %0d candidate %0d of %0d, variable %0d, sweep %0d", res.trials,
                   levels.size() - 1, level.next, level.cands.size(), variable, k + 1);

        forced.delete();
        foreach (levels[i]) if (levels[i].pushed_by >= 0) forced[levels[i].pushed_by] = 1;
        forced[variable] = 1;

        restore(level);
        res.trial_base.push_back(level);
        res.trial_var.push_back(variable);
        f = level.post[variable] < 0 ? MSG_MAX : -MSG_MAX;
        post[variable] = sat8(level.post[variable] + f - prior[variable]);
        trial_min = level.u;

        for (int t = 1; t <= job.trial_iter; t++) begin
          previous = hard;
          k++;
          sweep(0, job.norm, job.window, 1);
          if (sweep_x == 0) begin
            finish_success(res, previous, previous_plain ? k - 1 : job.max_iter, k, job);
            return res;
          end
          if (sweep_u == 0) begin
            finish_success(res, hard, job.max_iter, k, job);
            return res;
          end
          previous_plain = 0;
          if (sweep_u < min_u) begin
            min_u = sweep_u;
            best = hard;
          end
          if (sweep_u < trial_min) begin
            trial_min = sweep_u;
            rank_offers(job.k);
            trial_best = save(sweep_u);
            trial_best.sweep = k;
          end
          if (abort_after == k) begin
            finish_abort(res, best, min_u, job.max_iter, k, job);
            return res;
          end
        end

        if (trial_best != null && levels.size() < job.depth) begin
          trial_best.pushed_by = variable;
          levels.push_back(trial_best);
          if (trace)
            $display("model push: level %0d with U %0d and %0d candidates", levels.size() - 1, trial_best.u,
                     trial_best.cands.size());
          if (levels.size() - 1 > res.deepest) res.deepest = levels.size() - 1;
        end
      end
    end

    // parity-only pass of the last sweep
    if (sweep_late > 0) begin
      res.parity_pass = 1;
      if (code.satisfies(hard, synd)) begin
        finish_success(res, hard, job.max_iter, k, job);
        return res;
      end
    end

    res.status = ST_INVALID;
    res.iterations = job.max_iter;
    res.best_u = min_u;
    res.sweeps = k;
    res.late_last = sweep_late;
    res.set_corr(best, code.n);
    return res;
  endfunction

  function void finish_success(chv_result res, bit e[], int iterations, int sweeps, chv_job job);
    res.status = ST_SUCCESS;
    res.iterations = iterations;
    res.best_u = 0;
    res.sweeps = sweeps;
    res.late_last = sweep_late;
    res.set_corr(e, code.n);
  endfunction

  function void finish_abort(chv_result res, bit e[], int min_u, int iterations, int sweeps, chv_job job);
    res.status = ST_ABORTED;
    res.iterations = iterations;
    res.best_u = min_u;
    res.sweeps = sweeps;
    res.late_last = sweep_late;
    res.set_corr(e, code.n);
  endfunction

  static function chv_result rejected(bit [7:0] tag, bit [7:0] err);
    chv_result res = new();
    res.tag = tag;
    res.status = ST_REJECTED;
    res.err = err;
    res.has_corr = 0;
    return res;
  endfunction

  static function chv_result aborted_early(bit [7:0] tag);
    chv_result res = new();
    res.tag = tag;
    res.status = ST_ABORTED;
    res.err = ERR_NONE;
    res.has_corr = 0;
    return res;
  endfunction
endclass
