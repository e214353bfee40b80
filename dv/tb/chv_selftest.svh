typedef class chv_search_ref;

class chv_selftest;
  static function void expect_fault(string name, chv_code code, byte code_expected, int row, int index);
    byte got;
    int got_row;
    int got_index;
    code.check_pass(got, got_row, got_index);
    if (got != code_expected || got_row != row || got_index != index)
      chv_log::error($sformatf("check pass %s: expected %02h row %0d index %0d, got %02h row %0d index %0d",
                               name, code_expected, row, index, got, got_row, got_index));
  endfunction

  // two rows in two layers, checks 0 and 1 of weight 2 over variables 0 to 3
  static function chv_code base_table();
    chv_code code = new(4, 2, 2);
    code.set_desc(0, 0, 0, 2);
    code.set_slot(0, 0, 0);
    code.set_slot(0, 1, 1);
    code.layer_end[0] = 1;
    code.set_desc(1, 0, 1, 2);
    code.set_slot(1, 0, 1);
    code.set_slot(1, 1, 2);
    return code;
  endfunction

  static function void check_pass_cases();
    chv_code code;

    expect_fault("clean", base_table(), ERR_NONE, 0, 0);

    code = base_table();
    code.n = 0;
    expect_fault("dims n", code, ERR_DIMS, 0, 0);
    code = base_table();
    code.m = M_MAX + 1;
    expect_fault("dims m", code, ERR_DIMS, 0, 0);

    code = base_table();
    code.set_desc(1, 0, 1, 0);
    expect_fault("weight 0", code, ERR_WEIGHT, 1, 0);
    code = base_table();
    code.set_desc(0, 1, 1, 17);
    code.set_desc(0, 2, 1, 0, 0);
    expect_fault("weight 17", code, ERR_WEIGHT, 0, 1);

    // weight faults are found before overflow in the same row
    code = base_table();
    code.set_desc(0, 0, 0, 2, 0);
    code.set_desc(0, 1, 0, 2);
    code.set_desc(0, 2, 1, 20);
    expect_fault("weight before overflow", code, ERR_WEIGHT, 0, 2);

    code = base_table();
    code.set_desc(0, 0, 0, 2, 0);
    code.set_desc(0, 1, 0, 2);
    expect_fault("gap", code, ERR_ROW_OVERFLOW, 0, 1);
    if (CPW >= 2 && LANES / 16 + 1 <= CPW) begin
      code = base_table();
      for (int d = 0; d <= LANES / 16; d++) code.set_desc(0, d, d, 16);
      expect_fault("row sum", code, ERR_ROW_OVERFLOW, 0, LANES / 16);
    end

    code = base_table();
    code.set_desc(1, 0, 2, 2);
    expect_fault("check range", code, ERR_CHECK_RANGE, 1, 0);
    code = base_table();
    code.set_desc(1, 0, 0, 2);
    expect_fault("check repeat", code, ERR_CHECK_REPEAT, 1, 0);

    code = base_table();
    code.set_slot(1, 1, 4);
    expect_fault("var range", code, ERR_VAR_RANGE, 1, 1);
    code = base_table();
    code.set_slot(1, 1, 16'h8001);
    expect_fault("var high bit", code, ERR_VAR_RANGE, 1, 1);

    code = base_table();
    code.n = LANES + 4;
    code.set_slot(1, 1, LANES + 1);
    expect_fault("bank", code, ERR_BANK_CONFLICT, 1, 1);

    code = base_table();
    code.layer_end[0] = 0;
    expect_fault("layer", code, ERR_LAYER_REPEAT, 1, 0);

    code = base_table();
    code.m = 3;
    expect_fault("missing", code, ERR_CHECK_MISSING, 0, 0);

    begin
      int per_row = LANES / MAX_WEIGHT;
      int rows = E_MAX / LANES + 1;
      code = new(N_MAX, rows * per_row, rows);
      for (int r = 0; r < rows; r++) begin
        for (int d = 0; d < per_row; d++) code.set_desc(r, d, r * per_row + d, MAX_WEIGHT);
        for (int j = 0; j < LANES; j++) code.set_slot(r, j, j);
        code.layer_end[r] = 1;
      end
      expect_fault("edges", code, ERR_EDGES, 0, 0);
    end

    // first row fault wins over later rows
    code = base_table();
    code.set_slot(1, 1, 9);
    code.set_desc(0, 0, 5, 2);
    expect_fault("order", code, ERR_CHECK_RANGE, 0, 0);
  endfunction

  static function void norm_cases();
    int table_values[4][4] = '{'{31, 8, 1, 3}, '{28, 7, 1, 3}, '{24, 6, 1, 3}, '{18, 5, 0, 1}};
    int inputs[4] = '{31, 8, 1, 3};
    for (int c = 0; c < 4; c++)
      for (int i = 0; i < 4; i++)
        if (chv_model::norm(c, inputs[i]) != table_values[c][i])
          chv_log::error($sformatf("norm(%0d, %0d) = %0d, expected %0d", c, inputs[i],
                                   chv_model::norm(c, inputs[i]), table_values[c][i]));
    for (int c = 0; c < 4; c++)
      for (int v = 1; v < 32; v++)
        if (chv_model::norm(c, v) < chv_model::norm(c, v - 1) || chv_model::norm(c, v) > v)
          chv_log::error($sformatf("norm code %0d not monotonic at %0d", c, v));
  endfunction

  static function void lfsr_cases();
    bit [15:0] s = 1;
    int period = 0;
    do begin
      s = chv_model::lfsr_step(s);
      period++;
      if (s == 0) begin
        chv_log::error("LFSR reached zero");
        break;
      end
    end while (s != 1 && period < 70000);
    if (period != 65535) chv_log::error($sformatf("LFSR period %0d", period));
    if (chv_model::lfsr_step(16'h8000) != 16'h0001) chv_log::error("LFSR tap 15");
    if (chv_model::lfsr_step(16'h0400) != 16'h0801) chv_log::error("LFSR tap 10");
    if (chv_model::lfsr_step(16'h0002) != 16'h0004) chv_log::error("LFSR shift");
  endfunction

  // independent form of the check update: each R is the product of the others
  static function void check_update_cases(int count);
    for (int trial = 0; trial < count; trial++) begin
      int weight = chv_code_gen::pick(1, MAX_WEIGHT);
      int p_in[MAX_WEIGHT];
      int p_out[MAX_WEIGHT];
      bit s_in[MAX_WEIGHT];
      bit s_out[MAX_WEIGHT];
      int min1n;
      int min2n;
      int position;
      bit fast;
      bit first = chv_code_gen::pick(0, 3) == 0;
      int old1 = chv_code_gen::pick(0, 31);
      int old2 = chv_code_gen::pick(old1, 31);
      int old_pos = chv_code_gen::pick(0, weight - 1);
      bit synd_bit = chv_code_gen::pick(0, 1);
      int norm_code = chv_code_gen::pick(0, 3);
      bit parity = synd_bit;
      for (int j = 0; j < MAX_WEIGHT; j++) begin
        p_in[j] = chv_code_gen::pick(0, 254) - 127;
        s_in[j] = chv_code_gen::pick(0, 1);
      end
      chv_model::check_update(weight, p_in, first, old1, old2, old_pos, s_in, synd_bit, norm_code,
                              p_out, min1n, min2n, position, s_out, fast);
      for (int j = 0; j < weight; j++) begin
        int r_old = first ? 0 : (s_in[j] ? -1 : 1) * (j == old_pos ? old2 : old1);
        int q = p_in[j] - r_old;
        int low = 31;
        bit others = synd_bit;
        int r_new;
        int expected;
        for (int i = 0; i < weight; i++) begin
          int qi = p_in[i] - (first ? 0 : (s_in[i] ? -1 : 1) * (i == old_pos ? old2 : old1));
          int mi = chv_sat6(qi);
          if (i == j) continue;
          if ((mi < 0 ? -mi : mi) < low) low = mi < 0 ? -mi : mi;
          others ^= mi < 0;
        end
        r_new = (others ? -1 : 1) * chv_model::norm(norm_code, low);
        expected = chv_sat8(q + r_new);
        parity ^= expected < 0;
        if (p_out[j] != expected)
          chv_log::error($sformatf("check update w %0d slot %0d: P %0d expected %0d", weight, j, p_out[j], expected));
      end
      if (fast != parity) chv_log::error("check update fast parity");
      if (min1n > min2n) chv_log::error("check update min1n above min2n");
    end
  endfunction

  static function int unsatisfied(chv_code code, chv_result res, bit s[]);
    bit e[];
    bit out[];
    int count = 0;
    e = new[code.n];
    foreach (e[v]) e[v] = res.corr_bit(v);
    code.parity(e, s, out);
    foreach (out[c]) count += out[c];
    return count;
  endfunction

  // decoding invariants on random codes
  static function void decode_cases(int count);
    int successes = 0;
    int searched = 0;
    int search_wins = 0;
    int parity_passes = 0;
    for (int trial = 0; trial < count; trial++) begin
      chv_code_gen gen = new();
      chv_prior_gen pgen = new();
      chv_code code;
      chv_model model;
      chv_job job = new();
      chv_result res;
      chv_result res_off;
      int prior[];
      bit e[];
      bit s[];
      bit zero[];
      byte fault;
      int row;
      int index;

      void'(gen.randomize());
      void'(pgen.randomize());
      job.search_allowed = 1;
      void'(job.randomize());
      code = gen.build();
      code.check_pass(fault, row, index);
      if (fault != ERR_NONE) begin
        chv_log::error($sformatf("generated table fails the check pass: %02h row %0d index %0d", fault, row, index));
        continue;
      end
      code.prepare();
      model = new(code);
      pgen.build(code.n, prior);
      make_syndrome(code, chv_code_gen::pick(0, 20), chv_code_gen::pick(0, 3) == 0, e, s);

      res = model.decode(job, prior, s);
      begin
        chv_model other = new(code);
        chv_search_ref reference = new(other);
        chv_result res_ref = reference.run(job, prior, s);
        string lines[$];
        if (res.compare(res_ref, lines) != 0 || res.trials != res_ref.trials)
          foreach (lines[i]) chv_log::error($sformatf("recursive form differs (%s): %s", job.describe(), lines[i]));
      end
      successes += res.status == ST_SUCCESS;
      searched += res.trials > 0;
      search_wins += res.trials > 0 && res.status == ST_SUCCESS;
      parity_passes += res.parity_pass;
      if (res.status == ST_SUCCESS) begin
        bit hard[];
        hard = new[code.n];
        foreach (hard[v]) hard[v] = res.corr_bit(v);
        if (!code.satisfies(hard, s)) chv_log::error("model success without H e = s");
        if (res.best_u != 0) chv_log::error("model success with nonzero best U");
      end else if (res.status != ST_INVALID) begin
        chv_log::error("model status neither success nor invalid");
      end
      if (res.has_corr && res.best_u != unsatisfied(code, res, s))
        chv_log::error($sformatf("model best U %0d, the correction leaves %0d checks unsatisfied", res.best_u,
                                 unsatisfied(code, res, s)));
      if (res.trials > job.budget || (!job.search_on() && res.trials != 0))
        chv_log::error($sformatf("model trials %0d over budget %0d", res.trials, job.budget));
      if (res.sweeps > job.max_iter + res.trials * job.trial_iter)
        chv_log::error("model sweeps above the iteration limits");
      if (res.iterations > job.max_iter || res.iterations < 1)
        chv_log::error("model iterations out of range");
      if (res.status == ST_INVALID && res.iterations != job.max_iter)
        chv_log::error("model invalid job with iterations below the limit");

      // plain BP that succeeds, also in its pass, is unchanged by the search
      if (job.search_on()) begin
        chv_job plain = new();
        plain.max_iter = job.max_iter;
        plain.norm = job.norm;
        plain.window = job.window;
        plain.seed = job.seed;
        plain.tag = job.tag;
        res_off = model.decode(plain, prior, s);
        if (res_off.status == ST_SUCCESS) begin
          string lines[$];
          if (res.compare(res_off, lines) != 0 || res.trials != 0)
            chv_log::error($sformatf("search changed a plain-BP success: %s / %s", res.describe(), res_off.describe()));
        end
      end

      // zero syndrome with nonnegative priors
      zero = new[code.m];
      foreach (zero[c]) zero[c] = 0;
      foreach (prior[v]) if (prior[v] < 0) prior[v] = -prior[v];
      res = model.decode(job, prior, zero);
      if (res.status != ST_SUCCESS || res.sweeps != 1 || res.iterations != 1)
        chv_log::error($sformatf("zero syndrome: %s", res.describe()));
    end
    chv_log::info($sformatf("model self-test: %0d jobs, %0d success, %0d searched, %0d won by the search, %0d parity-only passes",
                            count, successes, searched, search_wins, parity_passes));
  endfunction

  // a restore with no forcing continues the uninterrupted run
  static function void restore_cases(int count);
    int compared = 0;
    for (int trial = 0; trial < count; trial++) begin
      chv_code_gen gen = new();
      chv_prior_gen pgen = new();
      chv_job job = new();
      chv_code code;
      chv_model straight;
      chv_model restored;
      chv_snapshot snap;
      int prior[];
      bit e[];
      bit s[];
      byte fault;
      int row;
      int index;
      int at;
      int ahead;

      void'(gen.randomize());
      void'(pgen.randomize());
      void'(job.randomize());
      code = gen.build();
      code.check_pass(fault, row, index);
      if (fault != ERR_NONE) continue;
      code.prepare();
      pgen.build(code.n, prior);
      make_syndrome(code, 15, chv_code_gen::pick(0, 1), e, s);
      straight = new(code);
      restored = new(code);
      straight.start_job(job, prior, s);
      restored.start_job(job, prior, s);
      at = chv_code_gen::pick(1, 4);
      ahead = chv_code_gen::pick(1, 4);
      for (int k = 1; k <= at; k++) begin
        straight.sweep(k == 1, job.norm, job.window, 1);
        restored.sweep(k == 1, job.norm, job.window, 1);
      end
      snap = restored.save(restored.sweep_u);
      for (int k = 0; k < ahead; k++) restored.sweep(0, job.norm, job.window, 1);
      restored.restore(snap);

      for (int t = 0; t < 3; t++) begin
        straight.sweep(0, job.norm, job.window, 1);
        restored.sweep(0, job.norm, job.window, 1);
        compared++;
        if (restored.post != straight.post || restored.min1n != straight.min1n ||
            restored.min2n != straight.min2n || restored.pos != straight.pos || restored.sign != straight.sign)
          chv_log::error($sformatf("restore: state differs %0d sweeps after the snapshot of sweep %0d", t + 1, at));
        if (restored.sweep_fast != straight.sweep_fast || restored.sweep_late != straight.sweep_late ||
            restored.hard != straight.hard)
          chv_log::error($sformatf("restore: U or hard decision differs %0d sweeps after sweep %0d", t + 1, at));
        // the first sweep after a restore sees the hard decision of the sweep before it, not of the snapshot
        if (t > 0 && restored.sweep_x != straight.sweep_x)
          chv_log::error($sformatf("restore: X differs %0d sweeps after sweep %0d", t + 1, at));
      end
    end
    chv_log::info($sformatf("restore self-test: %0d sweeps compared", compared));
    if (compared == 0) chv_log::error("restore self-test compared nothing");
  endfunction

  static function void run(int count);
    check_pass_cases();
    norm_cases();
    lfsr_cases();
    check_update_cases(count * 20);
    decode_cases(count);
    restore_cases(count);
  endfunction
endclass

// recursive form of the job flow, to cross-check chv_model::decode. Each sweep is judged as soon as it
// ends, from H e + s of the table and the LFSR values that the next sweep or the pass will use, instead of
// by the exact parities and offers of that next sweep.
class chv_search_ref;
  chv_model model;
  chv_code code;
  chv_job job;
  chv_result res;
  int sweeps;
  int min_x;
  bit best[];
  int path[$];
  int last_slot[];

  function new(chv_model model);
    this.model = model;
    code = model.code;
  endfunction

  // count, then key, then lower index
  static function bit ahead(int count_a, int key_a, int var_a, int count_b, int key_b, int var_b);
    if (count_a != count_b) return count_a > count_b;
    if (key_a != key_b) return key_a > key_b;
    return var_a < var_b;
  endfunction

  // the sweep just ended: its exact count, its state and its list
  function chv_snapshot judge(bit next_is_sweep);
    chv_snapshot snap;
    bit out[];
    bit unsatisfied_var[];
    bit [15:0] row_key[];
    int counts[$];
    int keys[$];
    int vars[$];
    int x = 0;

    code.parity(model.hard, model.synd, out);
    unsatisfied_var = new[code.n];
    foreach (out[c]) begin
      x += out[c];
      if (out[c])
        for (int i = 0; i < code.check_count[c]; i++) unsatisfied_var[code.check_var[code.check_start[c] + i]] = 1;
    end

    row_key = new[code.w];
    row_key[0] = model.lfsr;
    for (int r = 1; r < code.w; r++) row_key[r] = next_is_sweep ? chv_model::lfsr_step(row_key[r - 1]) : model.lfsr;

    if (job.search_on()) begin
      for (int v = 0; v < code.n; v++) begin
        int at = last_slot[v];
        if (at < 0 || !unsatisfied_var[v] || model.forced.exists(v)) continue;
        counts.push_back(chv_model::popcount(model.hist[v], job.window));
        keys.push_back(int'(row_key[at / LANES] ^ 16'((at % LANES) * 16'h9E37)));
        vars.push_back(v);
      end
    end

    snap = model.save(x);
    snap.cands.delete();
    snap.e = model.hard;
    while (snap.cands.size() < job.k && vars.size() > 0) begin
      int top = 0;
      for (int i = 1; i < vars.size(); i++)
        if (ahead(counts[i], keys[i], vars[i], counts[top], keys[top], vars[top])) top = i;
      snap.cands.push_back(vars[top]);
      counts.delete(top);
      keys.delete(top);
      vars.delete(top);
    end
    return snap;
  endfunction

  function void succeed(bit e[], int iterations);
    res.status = ST_SUCCESS;
    res.iterations = iterations;
    res.best_u = 0;
    res.set_corr(e, code.n);
  endfunction

  // one phase; found is the sweep that beats the running minimum last
  function bit phase(bit plain, int length, int start_min, output chv_snapshot found);
    chv_snapshot previous = null;
    int running = start_min;
    found = null;
    for (int j = 1; j <= length; j++) begin
      sweeps++;
      model.sweep(plain && j == 1, job.norm, job.window, 0);
      if (previous != null && previous.u == 0) begin
        succeed(previous.e, plain ? sweeps - 1 : job.max_iter);
        return 1;
      end
      if (model.sweep_fast == 0 && model.sweep_late == 0) begin
        succeed(model.hard, plain ? sweeps : job.max_iter);
        return 1;
      end
      if (previous != null) begin
        if (previous.u < min_x) begin
          min_x = previous.u;
          best = previous.e;
        end
        if (previous.u < running) begin
          running = previous.u;
          found = previous;
        end
      end
      previous = judge(j < length);
    end
    if (previous.u == 0) begin
      succeed(previous.e, job.max_iter);
      return 1;
    end
    if (previous.u < min_x) begin
      min_x = previous.u;
      best = previous.e;
    end
    if (previous.u < running) found = previous;
    return 0;
  endfunction

  function bit explore(chv_snapshot base, int level);
    while (base.next < base.cands.size()) begin
      int variable = base.cands[base.next];
      chv_snapshot pushed;
      base.next++;
      if (res.trials >= job.budget) return 0;
      res.trials++;
      model.forced.delete();
      foreach (path[i]) model.forced[path[i]] = 1;
      model.forced[variable] = 1;
      model.restore(base);
      model.post[variable] = chv_forced_post(base.post[variable], model.prior[variable]);
      if (phase(0, job.trial_iter, base.u, pushed)) return 1;
      if (pushed != null && level + 1 < job.depth) begin
        bit ended;
        if (level + 1 > res.deepest) res.deepest = level + 1;
        path.push_back(variable);
        ended = explore(pushed, level + 1);
        void'(path.pop_back());
        if (ended) return 1;
      end
    end
    return 0;
  endfunction

  function chv_result run(chv_job job, int prior[], bit synd[]);
    chv_snapshot level0;
    this.job = job;
    res = new();
    res.tag = job.tag;
    res.trials = 0;
    sweeps = 0;
    min_x = 1 << 30;
    path.delete();
    last_slot = new[code.n];
    foreach (last_slot[v]) last_slot[v] = -1;
    for (int index = 0; index < code.w * LANES; index++)
      if (code.last_occ[index]) last_slot[code.slot[index]] = index;
    model.start_job(job, prior, synd);
    best = model.hard;
    if (phase(1, job.max_iter, 1 << 30, level0) ||
        (job.search_on() && level0 != null && explore(level0, 0))) begin
      res.sweeps = sweeps;
      return res;
    end
    res.status = ST_INVALID;
    res.iterations = job.max_iter;
    res.best_u = min_x;
    res.sweeps = sweeps;
    res.set_corr(best, code.n);
    return res;
  endfunction
endclass
