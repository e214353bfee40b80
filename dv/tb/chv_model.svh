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

  // the sweep that the state ends
  int sweep;
  int phase;
  int step;
  int base_u;
  bit e[];
  int fast;
  int late;
  int late_vars[$];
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

  // job flow
  chv_job job;
  chv_result res;
  bit search;
  int sweeps;
  int min_x;
  bit best[];
  int plain_min;
  chv_snapshot level0;
  int trial_min;
  chv_snapshot trial_best;
  bit in_plain;
  int abort_after;
  bit abort_in_pass;

  // statistics for coverage and targets
  int total_late;
  int total_slots;
  int total_sweeps;
  int strong_row_max;
  int pushes;
  int trial_base_u;
  int trial_levels[$];
  chv_snapshot pushed[$];
  chv_snapshot decided[$];
  bit keep_decided;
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

  // one sweep over rows 0 to W-1; a parity-only pass changes nothing but the touch bits
  function void sweep(bit first, int norm_code, int window, bit want_offers, bit parity_only = 0);
    int p_in[MAX_WEIGHT];
    int p_out[MAX_WEIGHT];
    bit s_in[MAX_WEIGHT];
    bit s_out[MAX_WEIGHT];
    sweep_x = 0;
    offers.delete();
    if (!parity_only) begin
      sweep_u = 0;
      sweep_late = 0;
      sweep_fast = 0;
      late_vars.delete();
    end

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
        sweep_x += exact;

        if (!parity_only) begin
          check_update(weight, p_in, first, min1n[c], min2n[c], pos[c], s_in, synd[c], norm_code,
                       p_out, new1, new2, new_pos, s_out, fast);
          min1n[c] = new1;
          min2n[c] = new2;
          pos[c] = new_pos;
          sweep_fast += fast;
        end

        for (int j = 0; j < weight; j++) begin
          int index = r * LANES + start + j;
          int v = code.slot[index];
          bit hd_new = 0;
          if (!parity_only) begin
            bit hd_old = p_in[j] < 0;
            bit late;
            hd_new = p_out[j] < 0;
            late = !code.first_occ[index] && hd_new != hd_old;
            sign[index] = s_out[j];
            post[v] = p_out[j];
            sweep_late += late;
            if (late) late_vars.push_back(v);
          end
          touch[v] = (code.first_occ[index] ? 1'b0 : touch[v]) | exact;
          if (code.last_occ[index]) begin
            // the count is taken before this slot's history update
            if (want_offers && touch[v] && !forced.exists(v)) begin
              bit [15:0] key = key_base ^ 16'((start + j) * 16'h9E37);
              chv_offer offer = new(v, popcount(hist[v], window), int'(key), r);
              offers.push_back(offer);
            end
            if (!parity_only) begin
              hist[v] = {hist[v][6:0], hd_new ^ hard[v]};
              hard[v] = hd_new;
            end
          end
        end
      end
      if (!parity_only) begin
        total_slots += code.row_active[r];
        lfsr = lfsr_step(lfsr);
      end
    end

    all_offers = offers;
    if (!parity_only) begin
      sweep_u = sweep_fast + sweep_late;
      total_late += sweep_late;
      total_sweeps++;
    end
  endfunction

  // best K offers of the last sweep or pass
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

  // the sweep just completed, still undecided
  function chv_snapshot capture(int step);
    chv_snapshot snap;
    if (search) begin
      snap = save(0);
      snap.cands.delete();
    end else begin
      snap = new();
      snap.pushed_by = -1;
    end
    snap.sweep = sweeps;
    snap.e = hard;
    snap.fast = sweep_fast;
    snap.late = sweep_late;
    snap.late_vars = late_vars;
    snap.phase = res.trials;
    snap.step = step;
    snap.base_u = in_plain ? -1 : trial_base_u;
    return snap;
  endfunction

  // decision for the held sweep, on the exact count just evaluated
  function void decide(chv_snapshot held);
    held.u = sweep_x;
    if (keep_decided) decided.push_back(held);
    if (sweep_x < min_x) begin
      min_x = sweep_x;
      best = held.e;
    end
    if (!search) return;
    if (in_plain) begin
      if (sweep_x < plain_min) begin
        plain_min = sweep_x;
        rank_offers(job.k);
        held.cands = cands;
        level0 = held;
        res.first_cands = cands;
        res.first_sweep = held.sweep;
        res.first_late = held.late_vars;
        res.first_fast = held.fast;
        res.first_satisfied = code.satisfies(held.e, synd);
      end
    end else if (sweep_x < trial_min) begin
      trial_min = sweep_x;
      rank_offers(job.k);
      held.cands = cands;
      trial_best = held;
    end
  endfunction

  // plain BP or one trial with its pass, 1 when the job ended
  function bit phase(int length);
    chv_snapshot held = null;
    for (int j = 1; j <= length; j++) begin
      sweeps++;
      sweep(in_plain && j == 1, job.norm, job.window, search);
      if (j >= 2 && sweep_x == 0) begin
        finish_success(held.e, in_plain ? sweeps - 1 : job.max_iter);
        return 1;
      end
      if (sweep_u == 0) begin
        finish_success(hard, in_plain ? sweeps : job.max_iter);
        return 1;
      end
      if (j >= 2) decide(held);
      if (abort_after == sweeps && !(abort_in_pass && j == length)) begin
        finish_abort(j == length);
        return 1;
      end
      held = capture(j);
    end

    res.parity_pass++;
    sweep(0, job.norm, job.window, search, 1);
    if (sweep_x == 0) begin
      finish_success(held.e, job.max_iter);
      return 1;
    end
    decide(held);
    if (abort_after == sweeps) begin
      finish_abort(1);
      return 1;
    end
    return 0;
  endfunction

  // decode one job whose syndrome has arrived; abort_after > 0 ends it at that sweep's boundary,
  // or at the end of its pass when abort_in_pass is set and the sweep ends a phase
  function chv_result decode(chv_job job, int job_prior[], bit job_synd[], int abort_after = 0,
                             bit abort_in_pass = 0);
    chv_snapshot levels[$];
    this.job = job;
    this.abort_after = abort_after;
    this.abort_in_pass = abort_in_pass;
    res = new();
    res.tag = job.tag;
    res.err = ERR_NONE;
    res.trials = 0;
    res.parity_pass = 0;
    search = job.search_on();
    sweeps = 0;
    min_x = 32'h7fffffff;
    plain_min = min_x;
    level0 = null;
    trial_best = null;
    pushes = 0;
    trial_levels.delete();
    pushed.delete();
    decided.delete();
    start_job(job, job_prior, job_synd);
    best = hard;

    in_plain = 1;
    if (phase(job.max_iter)) return res;
    in_plain = 0;

    // backtracking search
    if (search && level0 != null) begin
      levels.push_back(level0);
      while (1) begin
        chv_snapshot level;
        int variable;

        while (levels.size() > 0 && levels[$].next >= levels[$].cands.size()) void'(levels.pop_back());
        if (levels.size() == 0 || res.trials >= job.budget) break;

        level = levels[$];
        variable = level.cands[level.next];
        level.next++;
        res.trials++;
        trial_levels.push_back(levels.size() - 1);
        if (trace)
          $display("model trial %0d: level %0d candidate %0d of %0d, variable %0d, sweep %0d", res.trials,
                   levels.size() - 1, level.next, level.cands.size(), variable, sweeps + 1);

        forced.delete();
        foreach (levels[i]) if (levels[i].pushed_by >= 0) forced[levels[i].pushed_by] = 1;
        forced[variable] = 1;

        restore(level);
        res.trial_base.push_back(level);
        res.trial_var.push_back(variable);
        post[variable] = chv_forced_post(level.post[variable], prior[variable]);
        trial_min = level.u;
        trial_base_u = level.u;
        trial_best = null;
        if (phase(job.trial_iter)) return res;

        if (trial_best != null && levels.size() < job.depth) begin
          trial_best.pushed_by = variable;
          levels.push_back(trial_best);
          pushes++;
          pushed.push_back(trial_best);
          if (trace)
            $display("model push: level %0d with U %0d and %0d candidates, sweep %0d of the trial",
                     levels.size() - 1, trial_best.u, trial_best.cands.size(), trial_best.step);
          if (levels.size() - 1 > res.deepest) res.deepest = levels.size() - 1;
        end
      end
    end

    res.status = ST_INVALID;
    res.iterations = job.max_iter;
    res.best_u = min_x;
    res.sweeps = sweeps;
    res.late_last = sweep_late;
    res.set_corr(best, code.n);
    return res;
  endfunction

  function void finish_success(bit e[], int iterations);
    res.status = ST_SUCCESS;
    res.iterations = iterations;
    res.best_u = 0;
    res.sweeps = sweeps;
    res.late_last = sweep_late;
    res.set_corr(e, code.n);
  endfunction

  // no decided sweep leaves no correction
  function void finish_abort(bit phase_end);
    res.status = ST_ABORTED;
    res.iterations = in_plain ? sweeps : job.max_iter;
    res.sweeps = sweeps;
    res.late_last = sweep_late;
    res.abort_phase_end = phase_end;
    if (min_x == 32'h7fffffff) begin
      res.best_u = 0;
      res.has_corr = 0;
      res.corr.delete();
    end else begin
      res.best_u = min_x;
      res.set_corr(best, code.n);
    end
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
