class chv_directed_search extends chv_tests;
  function new(chv_env env);
    super.new(env);
  endfunction

  // counter checks
  task automatic clear_counters();
    env.reg_write(`CHV_REG_CNT_CLEAR, 1);
    env.model_sweeps = 0;
    env.model_slots = 0;
    env.model_failed = 0;
  endtask

  task automatic check_perf(string what);
    bit [31:0] sweeps;
    bit [31:0] slots;
    bit [31:0] cycles;
    real utilization;
    env.reg_read(`CHV_REG_PERF_SWEEPS, sweeps);
    env.reg_read(`CHV_REG_PERF_SLOTS, slots);
    env.reg_read(`CHV_REG_PERF_CYCLES, cycles);
    if (env.code == null) return;
    if (sweeps != env.model_sweeps)
      chv_log::error($sformatf("%s: PERF_SWEEPS %0d, the jobs' sweeps add up to %0d", what, sweeps, env.model_sweeps));
    if (longint'(slots) != longint'(sweeps) * env.code.edges)
      chv_log::error($sformatf("%s: PERF_SLOTS %0d, PERF_SWEEPS %0d times %0d edges", what, slots, sweeps, env.code.edges));
    if (longint'(cycles) < longint'(sweeps) * env.code.w || longint'(cycles) > 2 * longint'(sweeps) * env.code.w)
      chv_log::error($sformatf("%s: PERF_CYCLES %0d outside W to 2W per sweep (%0d sweeps, W %0d)", what, cycles,
                               sweeps, env.code.w));
    utilization = cycles == 0 ? 0.0 : real'(slots) / (real'(LANES) * real'(cycles));
    $display("measured %s: %0d sweeps, lane utilization %0.3f", what, sweeps, utilization);
  endtask

  // commit a table and load both prior buffers
  task automatic setup(chv_code code, int prior[]);
    env.load_table(code);
    env.commit(code);
    if (env.code == null) begin
      chv_log::error("directed table was refused by the check pass");
      return;
    end
    env.load_priors(0, prior);
    env.load_priors(1, prior);
  endtask

  task automatic run_found(chv_code code, int prior[], chv_job job, bit s[], output chv_expect exp);
    begin
      chv_model first = new(code);
      chv_model second = new(code);
      chv_search_ref reference = new(second);
      chv_result flat = first.decode(job, prior, s);
      chv_result nested = reference.run(job, prior, s);
      string lines[$];
      if (flat.compare(nested, lines) != 0)
        foreach (lines[i]) chv_log::error($sformatf("recursive form of the model differs: %s", lines[i]));
    end
    setup(code, prior);
    clear_counters();
    job.prior_buffer = chv_code_gen::pick(0, 1);
    env.submit(job, exp);
    env.send_syndrome(exp, s);
    env.drain();
    check_perf(name);
  endtask

  function chv_job search_job(int depth);
    chv_job job = new();
    job.search_allowed = 1;
    if (!job.randomize() with { k > 0; budget > 0; }) chv_log::error("job randomize failed");
    job.depth = depth;
    return job;
  endfunction

  // oscillators after plain BP
  function int oscillators(chv_code code, chv_job job, int prior[], bit s[]);
    chv_model model = new(code);
    int count = 0;
    model.start_job(job, prior, s);
    for (int k = 1; k <= job.max_iter; k++) model.sweep(k == 1, job.norm, job.window, 0);
    for (int v = 0; v < code.n; v++) if (model.hist[v][3:0] == 4'b1111) count++;
    return count;
  endfunction

  task automatic search_oscillator();
    int found = 0;
    name = "search_oscillator";
    for (int attempt = 0; attempt < 20000 && found < scale(4); attempt++) begin
      chv_code_gen gen = small_gen();
      chv_prior_gen pgen = new();
      chv_code code;
      chv_model model;
      chv_result res;
      chv_job job;
      chv_expect exp;
      int prior[];
      bit e[];
      bit s[];
      gen.n = chv_code_gen::pick(6, 16);
      gen.m = chv_code_gen::pick(3, gen.n);
      code = gen.build();
      code.prepare();
      if (!pgen.randomize() with { strength <= 6; }) chv_log::error("prior randomize failed");
      pgen.build(code.n, prior);
      make_syndrome(code, 20, chv_code_gen::pick(0, 1), e, s);
      job = search_job(SNAPSHOTS);
      job.max_iter = chv_code_gen::pick(6, 12);
      job.window = 8;
      model = new(code);
      res = model.decode(job, prior, s);
      if (res.status != ST_INVALID || res.trials == 0 || res.deepest != SNAPSHOTS - 1) continue;
      if (oscillators(code, job, prior, s) < 2) continue;
      found++;
      chv_log::info($sformatf("oscillator case: N %0d M %0d W %0d, %s, trials %0d, deepest level %0d", code.n,
                              code.m, code.w, job.describe(), res.trials, res.deepest));
      job.tag = found;
      run_found(code, prior, job, s, exp);
    end
    if (found == 0) chv_log::error("no oscillator case that reaches the maximum depth was found");
  endtask

  // check 0 repeated with the opposite syndrome bit
  function chv_code with_contradiction(chv_code code);
    chv_code twin = new(code.n, code.m + 1, code.w + 1);
    int row;
    int index;
    for (int r = 0; r < code.w; r++) begin
      twin.layer_end[r] = code.layer_end[r];
      for (int d = 0; d < CPW; d++) twin.desc[r * CPW + d] = code.desc[r * CPW + d];
      for (int j = 0; j < LANES; j++) twin.slot[r * LANES + j] = code.slot[r * LANES + j];
      for (int d = 0; d < code.row_checks[r]; d++) begin
        if (code.desc_check[r * CPW + d] == 0) begin
          row = r;
          index = d;
        end
      end
    end
    twin.layer_end[code.w - 1] = 1;
    twin.layer_end[code.w] = 1;
    twin.set_desc(code.w, 0, code.m, code.desc_weight[row * CPW + index]);
    for (int j = 0; j < code.desc_weight[row * CPW + index]; j++)
      twin.set_slot(code.w, j, code.slot[row * LANES + code.desc_start[row * CPW + index] + j]);
    return twin;
  endfunction

  task automatic search_out_of_image();
    int found = 0;
    name = "search_out_of_image";
    for (int attempt = 0; attempt < 3000 && found < scale(4); attempt++) begin
      chv_code_gen gen = small_gen();
      chv_prior_gen pgen = new();
      chv_code base;
      chv_code code;
      chv_model model;
      chv_result res;
      chv_job job;
      chv_expect exp;
      int prior[];
      bit e[];
      bit s[];
      bit full[];
      byte fault;
      int row;
      int index;
      gen.n = chv_code_gen::pick(8, 40);
      gen.m = chv_code_gen::pick(4, gen.n < 20 ? gen.n : 20);
      base = gen.build();
      base.prepare();
      code = with_contradiction(base);
      code.check_pass(fault, row, index);
      if (fault != ERR_NONE) continue;
      code.prepare();
      if (!pgen.randomize()) chv_log::error("prior randomize failed");
      pgen.build(code.n, prior);
      make_syndrome(base, 10, 0, e, s);
      full = new[code.m];
      foreach (s[c]) full[c] = s[c];
      full[base.m] = !s[0];
      job = search_job(SNAPSHOTS);
      job.budget = chv_code_gen::pick(24, 48);
      job.k = chv_code_gen::pick(2, 6);
      job.trial_iter = chv_code_gen::pick(1, 3);
      job.max_iter = chv_code_gen::pick(3, 8);
      model = new(code);
      res = model.decode(job, prior, full);
      if (res.status != ST_INVALID) begin
        chv_log::error($sformatf("model ends a syndrome outside the image with status %0d", res.status));
        continue;
      end
      if (res.trials != job.budget || res.deepest != SNAPSHOTS - 1) continue;
      found++;
      chv_log::info($sformatf("out-of-image case: N %0d M %0d W %0d, %s, trials %0d", code.n, code.m, code.w,
                              job.describe(), res.trials));
      job.tag = 8'h40 + found;
      run_found(code, prior, job, full, exp);
    end
    if (found == 0) chv_log::error("no out-of-image case with a full budget and the maximum depth was found");
  endtask

  // every candidate lies on a check that the base leaves unsatisfied, and a late flip that broke one is
  // listed when K covers every variable of those checks
  function bit list_follows_parity(chv_code code, chv_snapshot base, bit s[], int k, int late[$]);
    bit out[];
    bit on_unsatisfied[int];
    bit hit = 0;
    code.parity(base.e, s, out);
    foreach (out[c])
      if (out[c]) for (int i = 0; i < code.check_count[c]; i++) on_unsatisfied[code.check_var[code.check_start[c] + i]] = 1;
    foreach (base.cands[i]) begin
      if (!on_unsatisfied.exists(base.cands[i])) begin
        chv_log::error($sformatf("model: candidate %0d touches no check that the base leaves unsatisfied",
                                 base.cands[i]));
        return 0;
      end
    end
    if (base.cands.size() == 0) begin
      chv_log::error("model: empty candidate list for a base that leaves checks unsatisfied");
      return 0;
    end
    foreach (late[i]) foreach (base.cands[j]) if (late[i] == base.cands[j]) hit = 1;
    if (!hit && k >= on_unsatisfied.num()) begin
      chv_log::error("model: late-flipping variable missing from the first candidate list");
      return 0;
    end
    return 1;
  endfunction

  task automatic search_r2();
    int found = 0;
    name = "search_r2";
    for (int attempt = 0; attempt < 400000 && found < scale(4); attempt++) begin
      chv_code code = tiny_code(2 + attempt % 4);
      chv_model model;
      chv_result res;
      chv_job job;
      chv_expect exp;
      int prior[];
      bit s[];
      code.prepare();
      prior = new[code.n];
      foreach (prior[v]) prior[v] = chv_code_gen::pick(0, 62) - 31;
      s = new[2];
      foreach (s[c]) s[c] = chv_code_gen::pick(0, 1);
      job = search_job(chv_code_gen::pick(1, SNAPSHOTS));
      job.max_iter = chv_code_gen::pick(1, 4);
      model = new(code);
      res = model.decode(job, prior, s);
      if (res.trials == 0 || res.first_fast != 0 || res.first_late.size() == 0 || res.first_satisfied) continue;
      if (!list_follows_parity(code, model.level0, s, job.k, res.first_late)) continue;
      found++;
      chv_log::info($sformatf("R2 case: N %0d, level 0 at sweep %0d, late flips %p, candidates %p, %s", code.n,
                              res.first_sweep, res.first_late, res.first_cands, job.describe()));
      job.tag = 8'h60 + found;
      run_found(code, prior, job, s, exp);
    end
    if (found == 0) chv_log::error("no R2 case with the search running was found");
  endtask

  // every variable ends in the last row
  function chv_code wide_last_row(int n);
    int rows = chv_code_gen::pick(2, 6);
    int m = 0;
    int last_checks = chv_code_gen::pick(1, CPW < 3 ? CPW : 3);
    chv_code code;
    int checks[$];
    int start = 0;
    int most = CPW < n / 4 ? CPW : n / 4;
    for (int r = 0; r < rows; r++) checks.push_back(chv_code_gen::pick(1, most < 3 ? most : 3));
    foreach (checks[r]) m += checks[r];
    code = new(n, m + last_checks, rows + 1);
    m = 0;
    for (int r = 0; r < rows; r++) begin
      bit used[int];
      int slot = 0;
      for (int d = 0; d < checks[r]; d++) begin
        int weight = chv_code_gen::pick(2, 4);
        code.set_desc(r, d, m++, weight);
        for (int j = 0; j < weight; j++) begin
          int v;
          do v = chv_code_gen::pick(0, n - 1); while (used.exists(v));
          used[v] = 1;
          code.set_slot(r, slot++, v);
        end
      end
      code.layer_end[r] = 1;
    end
    for (int d = 0; d < last_checks; d++) begin
      int weight = d == last_checks - 1 ? n - start : (n - start) / (last_checks - d);
      code.set_desc(rows, d, m++, weight);
      start += weight;
    end
    for (int j = 0; j < n; j++) code.set_slot(rows, j, j);
    code.layer_end[rows] = 1;
    return code;
  endfunction

  // last-row checks repeated in earlier rows
  function chv_code twin_last_row(int checks, int weight, int extra);
    int n = checks * weight + extra;
    int rows = checks + 1;
    chv_code code = new(n, 2 * checks, rows);
    for (int c = 0; c < checks; c++) begin
      code.set_desc(c, 0, checks + c, weight + (extra > 0 ? 1 : 0));
      for (int j = 0; j < weight; j++) code.set_slot(c, j, c * weight + j);
      if (extra > 0) code.set_slot(c, weight, checks * weight + chv_code_gen::pick(0, extra - 1));
      code.layer_end[c] = 1;
      code.set_desc(checks, c, c, weight);
    end
    for (int j = 0; j < checks * weight; j++) code.set_slot(checks, j, j);
    code.layer_end[checks] = 1;
    return code;
  endfunction

  // last-row oscillators after plain BP
  function int last_row_oscillators(chv_code code, chv_job job, int prior[], bit s[]);
    chv_model model = new(code);
    int count = 0;
    model.start_job(job, prior, s);
    for (int k = 1; k <= job.max_iter; k++) model.sweep(k == 1, job.norm, job.window, 1);
    foreach (model.all_offers[i])
      if (model.all_offers[i].row == code.w - 1 && model.all_offers[i].count >= 6) count++;
    return count;
  endfunction

  task automatic search_r3();
    int found = 0;
    int filtered = 0;
    int attempt;
    name = "search_r3";
    for (attempt = 0; attempt < 200000 && found < scale(4); attempt++) begin
      int checks = chv_code_gen::pick(CPW < 3 ? CPW : 3, CPW < 8 ? CPW : 8);
      int weight = chv_code_gen::pick(2, (LANES < 32 ? LANES : 32) / checks);
      chv_code code = attempt % 2 ? wide_last_row(chv_code_gen::pick(8, LANES < 16 ? LANES : 16))
                                  : twin_last_row(checks, weight, chv_code_gen::pick(0, LANES > 16 ? 2 : 0));
      chv_model model;
      chv_result res;
      chv_job job;
      chv_expect exp;
      int prior[];
      bit s[];
      byte fault;
      int row;
      int index;
      code.check_pass(fault, row, index);
      if (fault != ERR_NONE) begin
        chv_log::error($sformatf("wide-row table fails the check pass with %02h", fault));
        break;
      end
      code.prepare();
      prior = new[code.n];
      foreach (prior[v]) prior[v] = chv_code_gen::pick(0, 4) - 2;
      s = new[code.m];
      foreach (s[c]) s[c] = chv_code_gen::pick(0, 1);
      job = search_job(chv_code_gen::pick(1, SNAPSHOTS));
      job.k = chv_code_gen::pick(6, K_MAX);
      job.window = 8;
      job.max_iter = chv_code_gen::pick(8, 16);
      job.trial_iter = chv_code_gen::pick(2, 6);
      if (last_row_oscillators(code, job, prior, s) < 6) continue;
      filtered++;
      model = new(code);
      res = model.decode(job, prior, s);
      if (res.trials == 0 || model.strong_row_max < 6) continue;
      found++;
      chv_log::info($sformatf("R3 case: N %0d M %0d, %0d strong offers of one row ranked, %s, trials %0d", code.n,
                              code.m, model.strong_row_max, job.describe(), res.trials));
      job.tag = 8'h70 + found;
      run_found(code, prior, job, s, exp);
    end
    chv_log::info($sformatf("R3 search: %0d tables drawn, %0d with six oscillators in the last row", attempt, filtered));
    if (found == 0) chv_log::error("no row with six strong oscillators in one candidate list was found");
  endtask

  task automatic pulse_reset(int cycles);
    @(posedge env.ctl.clk);
    chv_log::info($sformatf("reset for %0d cycles", cycles));
    env.ctl.rst_n <= 0;
    env.idle();
    env.forget();
    repeat (cycles) @(posedge env.ctl.clk);
    env.ctl.rst_n <= 1;
    @(posedge env.ctl.clk);
  endtask

  task automatic search_reset_restore();
    chv_code code;
    chv_job job;
    int prior[];
    bit s[];
    int plain_cycles;
    int found = 0;
    name = "search_reset_restore";

    // a job whose search runs trials
    for (int attempt = 0; attempt < 5000 && found == 0; attempt++) begin
      chv_code_gen gen = small_gen();
      chv_prior_gen pgen = new();
      chv_model model;
      chv_result res;
      bit e[];
      code = gen.build();
      code.prepare();
      if (!pgen.randomize()) chv_log::error("prior randomize failed");
      pgen.build(code.n, prior);
      make_syndrome(code, 20, 1, e, s);
      job = search_job(chv_code_gen::pick(1, SNAPSHOTS));
      job.budget = chv_code_gen::pick(2, 6);
      model = new(code);
      res = model.decode(job, prior, s);
      if (res.trials > 0) found = 1;
    end
    if (found == 0) begin
      chv_log::error("no job with trials was found");
      return;
    end
    env.knobs.quiet();

    // plain BP alone places the first restore
    begin
      chv_job plain = new();
      chv_expect exp;
      plain.max_iter = job.max_iter;
      plain.norm = job.norm;
      plain.window = job.window;
      plain.seed = job.seed;
      plain.tag = 8'h81;
      setup(code, prior);
      env.submit(plain, exp);
      env.send_syndrome(exp, s);
      env.drain();
      plain_cycles = env.first_beat_cycle - exp.packet.last_cycle;
    end
    chv_log::info($sformatf("restore case: N %0d M %0d W %0d, %s, plain BP answers %0d cycles after the syndrome",
                            code.n, code.m, code.w, job.describe(), plain_cycles));

    for (int offset = plain_cycles - 40; offset < plain_cycles + code.ic(); offset += 6) begin
      chv_expect exp;
      if (offset < 1) continue;
      job.tag = 8'h82;
      env.submit(job, exp);
      env.send_syndrome(exp, s);
      wait (exp.packet.finished);
      repeat (offset) @(posedge env.ctl.clk);
      chv_log::info($sformatf("offset %0d", offset));
      pulse_reset(chv_code_gen::pick(1, 4));
      setup(code, prior);
      job.tag = 8'h83;
      env.submit(job, exp);
      env.send_syndrome(exp, s);
      env.drain();
    end
  endtask
  // one plain-BP job, then one search job on which the model runs trials
  task automatic plain_and_search();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    chv_job job = plain_job(8'h21);
    chv_expect exp;
    int found = 0;
    name = "plain_and_search";
    new_code(gen);
    if (!pgen.randomize()) chv_log::error("prior randomize failed");
    run_job(job, pgen, 5, 0, exp);
    env.drain();

    for (int attempt = 0; attempt < 20000 && found == 0; attempt++) begin
      chv_code code;
      chv_model model;
      chv_result res;
      int prior[];
      bit e[];
      bit s[];
      gen = small_gen();
      gen.n = chv_code_gen::pick(6, 16);
      gen.m = chv_code_gen::pick(3, gen.n);
      code = gen.build();
      code.prepare();
      if (!pgen.randomize()) chv_log::error("prior randomize failed");
      pgen.build(code.n, prior);
      make_syndrome(code, 20, 0, e, s);
      job = search_job(chv_code_gen::pick(1, SNAPSHOTS));
      job.max_iter = chv_code_gen::pick(2, 8);
      model = new(code);
      res = model.decode(job, prior, s);
      if (res.trials == 0) continue;
      found = 1;
      job.tag = 8'h22;
      chv_log::info($sformatf("search case: N %0d M %0d W %0d, %s, trials %0d", code.n, code.m, code.w,
                              job.describe(), res.trials));
      run_found(code, prior, job, s, exp);
    end
    if (found == 0) chv_log::error("no search case with trials was found");
  endtask

endclass
