class chv_frozen;
  string label;
  chv_code code;
  int prior[];
  bit synd[];
  chv_job job;

  function void write(int fd);
    string line;
    $fdisplay(fd, "case %s", label);
    $fdisplay(fd, "code %0d %0d %0d", code.n, code.m, code.w);
    for (int r = 0; r < code.w; r++) begin
      int checks = 0;
      int slots = 0;
      while (checks < CPW && code.desc_valid(r, checks)) begin
        slots += code.desc_wt(r, checks);
        checks++;
      end
      line = $sformatf("row %0d %0d", code.layer_end[r], checks);
      for (int d = 0; d < checks; d++) line = {line, $sformatf(" %0d %0d", code.desc_chk(r, d), code.desc_wt(r, d))};
      for (int j = 0; j < slots; j++) line = {line, $sformatf(" %0d", code.slot[r * LANES + j])};
      $fdisplay(fd, "%s", line);
    end
    line = "prior";
    foreach (prior[v]) line = {line, $sformatf(" %0d", prior[v])};
    $fdisplay(fd, "%s", line);
    line = "synd";
    foreach (synd[c]) line = {line, $sformatf(" %0d", synd[c])};
    $fdisplay(fd, "%s", line);
    $fdisplay(fd, "job %0d %0d %0d %0d %0d %0d %0d %0d", job.max_iter, job.trial_iter, job.depth, job.k, job.budget,
              job.window, job.norm, job.seed);
    $fdisplay(fd, "end");
  endfunction

  // null at the end of the file or on a malformed case
  static function chv_frozen read(int fd, string path);
    chv_frozen item = new();
    string word;
    int n;
    int m;
    int w;
    int value;
    int fields[8];
    if ($fscanf(fd, "%s", word) != 1) return null;
    if (word != "case" || $fscanf(fd, "%s", item.label) != 1) begin
      chv_log::error($sformatf("%s: case expected, read %s", path, word));
      return null;
    end
    if ($fscanf(fd, "%s %d %d %d", word, n, m, w) != 4 || word != "code") begin
      chv_log::error($sformatf("%s: bad code line in case %s", path, item.label));
      return null;
    end
    item.code = new(n, m, w);
    for (int r = 0; r < w; r++) begin
      int layer_end;
      int checks;
      int slots = 0;
      if ($fscanf(fd, "%s %d %d", word, layer_end, checks) != 3 || word != "row" || checks > CPW) begin
        chv_log::error($sformatf("%s: bad row %0d in case %s", path, r, item.label));
        return null;
      end
      item.code.layer_end[r] = layer_end;
      for (int d = 0; d < checks; d++) begin
        int check;
        int weight;
        void'($fscanf(fd, "%d %d", check, weight));
        item.code.set_desc(r, d, check, weight);
        slots += weight;
      end
      for (int j = 0; j < slots; j++) begin
        void'($fscanf(fd, "%d", value));
        item.code.set_slot(r, j, value);
      end
    end
    void'($fscanf(fd, "%s", word));
    item.prior = new[n];
    foreach (item.prior[v]) void'($fscanf(fd, "%d", item.prior[v]));
    void'($fscanf(fd, "%s", word));
    item.synd = new[m];
    foreach (item.synd[c]) begin
      void'($fscanf(fd, "%d", value));
      item.synd[c] = value;
    end
    if ($fscanf(fd, "%s %d %d %d %d %d %d %d %d", word, fields[0], fields[1], fields[2], fields[3], fields[4],
                fields[5], fields[6], fields[7]) != 9 || word != "job") begin
      chv_log::error($sformatf("%s: bad job line in case %s", path, item.label));
      return null;
    end
    item.job = new();
    item.job.search_allowed = 1;
    item.job.max_iter = fields[0];
    item.job.trial_iter = fields[1];
    item.job.depth = fields[2];
    item.job.k = fields[3];
    item.job.budget = fields[4];
    item.job.window = fields[5];
    item.job.norm = fields[6];
    item.job.seed = fields[7];
    if ($fscanf(fd, "%s", word) != 1 || word != "end") begin
      chv_log::error($sformatf("%s: case %s does not end", path, item.label));
      return null;
    end
    return item;
  endfunction
endclass

class chv_directed_exact extends chv_directed_search;
  function new(chv_env env);
    super.new(env);
  endfunction

  static task run(chv_env env, string test);
    chv_directed_exact tests = new(env);
    int find = 0;
    void'($value$plusargs("FIND=%d", find));
    tests.name = test;
    case (test)
      "exact_x1": tests.frozen_cases("x1", '{"plain", "trial"}, find);
      "exact_x2": tests.frozen_cases("x2", '{"plain_w1", "plain_w2", "trial_w1", "trial_w2"}, find);
      "exact_x3": begin
        tests.abort_first_sweep();
        tests.abort_in_pass();
      end
      "exact_x4": tests.frozen_cases("x4", '{"pop"}, find);
      "exact_x5": tests.exact_random();
      "sweep_drain": tests.sweep_drain();
      "bound_constants": tests.bound_constants();
      "abort_launch": tests.abort_launch();
      default: chv_log::error($sformatf("unknown test %s", test));
    endcase
  endtask

  // tables that are legal in both builds: at most four checks of weight four per row, N at most 16
  function chv_code both_builds_table(int rows);
    chv_code code;
    if (rows == 0) begin
      chv_code_gen gen = new();
      gen.n = chv_code_gen::pick(3, 16);
      gen.m = chv_code_gen::pick(2, gen.n < 10 ? gen.n : 10);
      gen.max_weight = chv_code_gen::pick(2, 4);
      gen.max_checks = chv_code_gen::pick(1, 4);
      gen.idle_pct = 0;
      gen.layer_pct = chv_code_gen::pick(30, 100);
      gen.reuse_pct = chv_code_gen::pick(0, 60);
      code = gen.build();
    end else begin
      int checks[2];
      int weights[2][4];
      int n = chv_code_gen::pick(2, 16);
      int m = 0;
      for (int r = 0; r < rows; r++) begin
        int room = n;
        checks[r] = chv_code_gen::pick(1, n < 4 ? n : 4);
        for (int d = 0; d < checks[r]; d++) begin
          int most = room - (checks[r] - d - 1);
          weights[r][d] = chv_code_gen::pick(1, most < 4 ? most : 4);
          room -= weights[r][d];
        end
        m += checks[r];
      end
      code = new(n, m, rows);
      m = 0;
      for (int r = 0; r < rows; r++) begin
        int order[$];
        int next = 0;
        for (int v = 0; v < n; v++) order.push_back(v);
        order.shuffle();
        for (int d = 0; d < checks[r]; d++) begin
          code.set_desc(r, d, m++, weights[r][d]);
          for (int j = 0; j < weights[r][d]; j++) begin
            code.set_slot(r, next, order[next]);
            next++;
          end
        end
        code.layer_end[r] = 1;
      end
    end
    return code;
  endfunction

  function chv_frozen draw(string kind);
    chv_frozen item = new();
    byte fault;
    int row;
    int index;
    bit e[];
    item.code = both_builds_table(kind == "x2" ? chv_code_gen::pick(1, 2) : 0);
    item.code.check_pass(fault, row, index);
    if (fault != ERR_NONE) return null;
    item.code.prepare();
    item.prior = new[item.code.n];
    foreach (item.prior[v]) item.prior[v] = chv_code_gen::pick(0, 62) - 31;
    if (chv_code_gen::pick(0, 1)) foreach (item.prior[v]) item.prior[v] = item.prior[v] / 4;
    make_syndrome(item.code, 20, chv_code_gen::pick(0, 1), e, item.synd);
    item.job = new();
    item.job.search_allowed = 1;
    item.job.max_iter = chv_code_gen::pick(2, 10);
    item.job.trial_iter = chv_code_gen::pick(kind == "x1" || kind == "x2" ? 2 : 1, 5);
    item.job.depth = chv_code_gen::pick(kind == "x4" ? 2 : 1, 2);
    item.job.k = chv_code_gen::pick(1, 8);
    item.job.budget = chv_code_gen::pick(1, 16);
    item.job.window = chv_code_gen::pick(1, 8);
    item.job.norm = chv_code_gen::pick(0, 3);
    item.job.seed = chv_code_gen::pick(0, 65535);
    return item;
  endfunction

  static function bit same_correction(chv_result res, bit e[]);
    foreach (e[v]) if (res.corr_bit(v) != e[v]) return 0;
    return 1;
  endfunction

  // the category of the wanted shape that the model shows, or an empty string
  function string shape(string kind, chv_frozen item, output string detail);
    chv_model model = new(item.code);
    chv_result res;
    detail = "";
    model.keep_decided = 1;
    res = model.decode(item.job, item.prior, item.synd);

    if (kind == "x1") begin
      // plain-BP sweep whose count at update overstates X, captured and returned with best U 1
      chv_snapshot base = model.level0;
      if (res.status == ST_INVALID && res.best_u == 1 && base != null && base.u == 1 && base.fast >= 1 &&
          base.late >= 1 && same_correction(res, base.e)) begin
        foreach (model.decided[i]) begin
          chv_snapshot earlier = model.decided[i];
          if (earlier.phase == 0 && earlier.sweep < base.sweep && earlier.fast + earlier.late <= base.fast + base.late) begin
            detail = $sformatf("level 0 at sweep %0d with X 1, %0d checks unsatisfied at update and %0d late flips; sweep %0d had %0d and %0d",
                               base.sweep, base.fast, base.late, earlier.sweep, earlier.fast, earlier.late);
            return "plain";
          end
        end
      end
      // trial whose only improvement is its last sweep, through a late flip, and that pushes
      foreach (model.pushed[i]) begin
        chv_snapshot top = model.pushed[i];
        bit earlier_better = 0;
        if (top.step != item.job.trial_iter || top.late == 0 || top.fast + top.late < top.base_u) continue;
        foreach (model.decided[j])
          if (model.decided[j].phase == top.phase && model.decided[j].step < top.step &&
              model.decided[j].u < top.base_u) earlier_better = 1;
        if (earlier_better) continue;
        detail = $sformatf("trial %0d pushes its last sweep %0d: X %0d below U_d %0d, %0d unsatisfied at update, %0d late flips",
                           top.phase, top.step, top.u, top.base_u, top.fast, top.late);
        return "trial";
      end
    end

    if (kind == "x2") begin
      string rows = $sformatf("_w%0d", item.code.w);
      if (model.level0 != null && item.job.max_iter >= 2 && model.level0.sweep == item.job.max_iter - 1 &&
          res.trials > 0) begin
        detail = $sformatf("level 0 at sweep %0d of %0d, %0d trials", model.level0.sweep, item.job.max_iter, res.trials);
        return {"plain", rows};
      end
      foreach (model.pushed[i]) begin
        if (model.pushed[i].step == item.job.trial_iter - 1 && model.pushed[i].next > 0) begin
          detail = $sformatf("trial %0d pushes sweep %0d of %0d, restored %0d times", model.pushed[i].phase,
                             model.pushed[i].step, item.job.trial_iter, model.pushed[i].next);
          return {"trial", rows};
        end
      end
    end

    if (kind == "x4" && item.job.depth == 2 && model.level0 != null) begin
      for (int t = 1; t < model.trial_levels.size(); t++) begin
        if (model.trial_levels[t - 1] != 1 || model.trial_levels[t] != 0) continue;
        foreach (model.decided[i]) begin
          chv_snapshot last = model.decided[i];
          if (last.phase == t && last.step == item.job.trial_iter && last.u < model.level0.u) begin
            detail = $sformatf("level-1 trial %0d ends with X %0d, level 0 has U %0d, level-0 trial %0d follows the pop",
                               t, last.u, model.level0.u, t + 1);
            return "pop";
          end
        end
      end
    end
    return "";
  endfunction

  task automatic frozen_cases(string kind, string categories[], int find);
    string path = {"dv/tests/exact/", kind, ".txt"};
    chv_frozen items[$];
    int seen[string];
    foreach (categories[i]) seen[categories[i]] = 0;

    if (find > 0) begin
      string out_path = {"build/exact/", kind, ".txt"};
      int fd;
      bit missing = 1;
      void'($system("mkdir -p build/exact"));
      fd = $fopen(out_path, "w");
      for (int attempt = 0; attempt < 2000000 && missing; attempt++) begin
        chv_frozen item = draw(kind);
        string detail;
        string got;
        if (item == null) continue;
        got = shape(kind, item, detail);
        if (got == "" || !seen.exists(got) || seen[got] >= find) continue;
        seen[got]++;
        item.label = $sformatf("%s_%0d", got, seen[got]);
        item.write(fd);
        items.push_back(item);
        chv_log::info($sformatf("found %s after %0d draws: %s", item.label, attempt, detail));
        missing = 0;
        foreach (seen[c]) if (seen[c] < find) missing = 1;
      end
      $fclose(fd);
      chv_log::info($sformatf("cases written to %s", out_path));
      foreach (seen[c]) seen[c] = 0;
    end else begin
      int fd = $fopen(path, "r");
      if (fd == 0) begin
        chv_log::error($sformatf("cannot open %s", path));
        return;
      end
      while (1) begin
        chv_frozen item = chv_frozen::read(fd, path);
        if (item == null) break;
        items.push_back(item);
      end
      $fclose(fd);
    end

    foreach (items[i]) begin
      chv_frozen item = items[i];
      chv_expect exp;
      string detail;
      string got;
      byte fault;
      int row;
      int index;
      item.code.check_pass(fault, row, index);
      if (fault != ERR_NONE) begin
        chv_log::error($sformatf("case %s: table fails the check pass with %02h", item.label, fault));
        continue;
      end
      item.code.prepare();
      got = shape(kind, item, detail);
      if (got == "" || !seen.exists(got)) begin
        chv_log::error($sformatf("case %s no longer shows its shape in the model", item.label));
        continue;
      end
      seen[got]++;
      chv_log::info($sformatf("case %s: N %0d M %0d W %0d, %s; %s", item.label, item.code.n, item.code.m,
                              item.code.w, item.job.describe(), detail));
      item.job.tag = 8'hc0 + i;
      run_found(item.code, item.prior, item.job, item.synd, exp);
    end
    foreach (seen[c]) if (seen[c] == 0) chv_log::error($sformatf("no %s case of %s was run", c, kind));
  endtask

  // long tables so that an abort can land inside one sweep or pass
  function chv_code long_table();
    chv_code_gen gen = new();
    chv_code code;
    byte fault;
    int row;
    int index;
    gen.n = chv_code_gen::pick(12, LANES < 24 ? LANES : 24);
    gen.m = chv_code_gen::pick(120, 160);
    gen.max_weight = 3;
    gen.max_checks = 1;
    gen.idle_pct = 0;
    gen.layer_pct = 100;
    gen.reuse_pct = 30;
    code = gen.build();
    code.check_pass(fault, row, index);
    if (fault != ERR_NONE) return null;
    code.prepare();
    return code;
  endfunction

  function chv_job plain_long(bit [7:0] tag, int max_iter);
    chv_job job = new();
    job.tag = tag;
    job.max_iter = max_iter;
    job.norm = chv_code_gen::pick(0, 3);
    job.window = 8;
    job.seed = chv_code_gen::pick(0, 65535);
    return job;
  endfunction

  // job B aborted in its first sweep, right behind job A with a nonzero correction
  task automatic abort_first_sweep();
    chv_code code;
    int prior[];
    int hits = 0;
    do code = long_table(); while (code == null);
    prior = new[code.n];
    foreach (prior[v]) prior[v] = chv_code_gen::pick(0, 62) - 31;
    setup(code, prior);
    for (int round = 0; round < 8; round++) begin
      chv_job first;
      chv_job second;
      chv_expect exp_first;
      chv_expect exp_second;
      chv_result first_res;
      bit s_first[];
      bit s_second[];
      bit e[];
      bit nonzero = 0;
      int done_before;
      int delay;
      int unsigned performed;
      bit [1:0] resp;

      first = plain_long(8'h20 + 2 * round, 20);
      do begin
        chv_model model = new(env.code);
        make_syndrome(env.code, 20, 1, e, s_first);
        first_res = model.decode(first, prior, s_first);
        nonzero = 0;
        foreach (first_res.corr[i]) if (first_res.corr[i] != 0) nonzero = 1;
      end while (!nonzero);
      second = plain_long(8'h21 + 2 * round, 50);
      make_syndrome(env.code, 20, 1, e, s_second);

      first.prior_buffer = 0;
      second.prior_buffer = 0;
      done_before = env.results;
      env.submit(first, exp_first);
      env.send_syndrome(exp_first, s_first);
      env.submit(second, exp_second);
      env.send_syndrome(exp_second, s_second);
      exp_second.abort_after = -1;
      wait (env.results == done_before + 1);
      delay = chv_code_gen::pick(4, code.w);
      repeat (delay) @(posedge env.ctl.clk);
      env.axil.write(`CHV_REG_ABORT, {24'd0, second.tag}, resp, performed);
      exp_second.abort_cycle = performed;
      env.drain();
      if (env.last_got == null || env.last_got.tag != second.tag) begin
        chv_log::error("no result of the aborted job");
        continue;
      end
      chv_log::info($sformatf("abort %0d cycles after the previous result: status %0d, sweeps %0d, correction %0d, best U %0d",
                              delay, env.last_got.status, env.last_got.sweeps, env.last_got.has_corr,
                              env.last_got.best_u));
      if (env.last_got.status == ST_ABORTED && env.last_got.sweeps == 1) begin
        hits++;
        if (env.last_got.has_corr || env.last_got.best_u != 0)
          chv_log::error("job aborted in its first sweep carries a correction or a best U");
      end
    end
    if (hits == 0) chv_log::error("no abort landed in the first sweep");
  endtask

  // aborts across the last plain-BP sweep and its pass, where the pass finds a new minimum
  task automatic abort_in_pass();
    chv_code code;
    chv_job job;
    int prior[];
    bit s[];
    bit e[];
    int found = 0;
    int plain_cycles;
    int in_pass = 0;
    for (int attempt = 0; attempt < 200 && found == 0; attempt++) begin
      chv_model model;
      chv_result res;
      code = long_table();
      if (code == null) continue;
      model = new(code);
      model.keep_decided = 1;
      prior = new[code.n];
      foreach (prior[v]) prior[v] = chv_code_gen::pick(0, 62) - 31;
      job = plain_long(8'h50, chv_code_gen::pick(2, 5));
      for (int draw = 0; draw < 50 && found == 0; draw++) begin
        make_syndrome(code, 10, chv_code_gen::pick(0, 1), e, s);
        res = model.decode(job, prior, s);
        if (res.status != ST_INVALID || model.decided.size() < 2) continue;
        found = 1;
        for (int i = 0; i + 1 < model.decided.size(); i++)
          if (model.decided[i].u <= model.decided[model.decided.size() - 1].u) found = 0;
      end
    end
    if (found == 0) begin
      chv_log::error("no job whose pass finds a new minimum was found");
      return;
    end
    setup(code, prior);
    begin
      chv_expect exp;
      job.prior_buffer = 0;
      env.submit(job, exp);
      env.send_syndrome(exp, s);
      env.drain();
      plain_cycles = env.first_beat_cycle - exp.packet.last_cycle;
    end
    chv_log::info($sformatf("pass case: N %0d M %0d W %0d, %s, result %0d cycles after the syndrome", code.n, code.m,
                            code.w, job.describe(), plain_cycles));
    for (int offset = plain_cycles - 3 * code.w; offset < plain_cycles; offset += code.w / 6) begin
      chv_expect exp;
      int unsigned performed;
      bit [1:0] resp;
      if (offset < 1) continue;
      job.tag = 8'h51;
      env.submit(job, exp);
      env.send_syndrome(exp, s);
      exp.abort_after = -1;
      wait (exp.packet.finished);
      repeat (offset) @(posedge env.ctl.clk);
      env.axil.write(`CHV_REG_ABORT, {24'd0, job.tag}, resp, performed);
      exp.abort_cycle = performed;
      env.drain();
      chv_log::info($sformatf("abort at offset %0d: status %0d, sweeps %0d, best U %0d, pass decision %0d", offset,
                              env.last_got.status, env.last_got.sweeps, env.last_got.best_u, exp.abort_in_pass));
      in_pass += exp.abort_in_pass;
    end
    if (in_pass == 0) chv_log::error("no abort during the pass ended with the pass's decision");
  endtask

  function int pops(chv_model model);
    int count = 0;
    for (int t = 1; t < model.trial_levels.size(); t++)
      if (model.trial_levels[t] < model.trial_levels[t - 1]) count++;
    return count;
  endfunction

  // random search jobs, one-row tables, and jobs that spend the budget with pops from deep levels
  task automatic exact_random();
    int deep = 0;
    int one_row = 0;
    for (int round = 0; round < 3; round++) begin
      chv_prior_gen pgen = new();
      chv_code code;
      if (!env.knobs.randomize()) chv_log::error("knobs randomize failed");
      if (round == 1) begin
        byte fault;
        int row;
        int index;
        do begin
          code = both_builds_table(1);
          code.check_pass(fault, row, index);
        end while (fault != ERR_NONE);
        env.load_table(code);
        env.commit(code);
      end else begin
        new_code(small_gen());
      end
      for (int i = 0; i < scale(8); i++) begin
        chv_job job = search_job(chv_code_gen::pick(1, SNAPSHOTS));
        chv_expect exp;
        job.tag = 8'h10 * round + i;
        if (!pgen.randomize()) chv_log::error("prior randomize failed");
        run_job(job, pgen, 15, chv_code_gen::pick(0, 1), exp);
        cross_check(job, exp);
        one_row += env.code.w == 1;
      end
      env.drain();
    end

    for (int attempt = 0; attempt < 20000 && deep < scale(6); attempt++) begin
      chv_frozen item = draw("x5");
      chv_model model;
      chv_result res;
      chv_expect exp;
      if (item == null) continue;
      item.job.depth = chv_code_gen::pick(2, SNAPSHOTS);
      item.job.budget = chv_code_gen::pick(8, 24);
      item.job.k = chv_code_gen::pick(2, 4);
      model = new(item.code);
      res = model.decode(item.job, item.prior, item.synd);
      if (res.trials != item.job.budget || res.deepest != item.job.depth - 1 || pops(model) < 2) continue;
      deep++;
      chv_log::info($sformatf("full-budget case: N %0d W %0d, %s, deepest level %0d, %0d pops, %0d pushes", item.code.n,
                              item.code.w, item.job.describe(), res.deepest, pops(model), model.pushes));
      item.job.tag = 8'h80 + deep;
      run_found(item.code, item.prior, item.job, item.synd, exp);
    end
    chv_log::info($sformatf("exact_random: %0d jobs on one-row tables, %0d full-budget jobs with deep pops", one_row, deep));
    if (deep == 0) chv_log::error("no full-budget job with pops from the deepest level was found");
    if (one_row == 0) chv_log::error("no job ran on a one-row table");
  endtask

  // three rows in a chain, each stalling behind the one before, so that the last row of a sweep loses
  // a cycle to the row ahead, one to the hold of its own first row at WB and one to its own stall
  function chv_code chain_table();
    chv_code code = new(4, 3, 3);
    int label[$] = '{0, 1, 2, 3};
    label.shuffle();
    for (int r = 0; r < 3; r++) begin
      code.set_desc(r, 0, r, 2);
      code.set_slot(r, 0, label[r]);
      code.set_slot(r, 1, label[r + 1]);
      code.layer_end[r] = 1;
    end
    return code;
  endfunction

  task automatic sweep_drain();
    int long_jobs = 0;
    name = "sweep_drain";
    for (int round = 0; round < 3; round++) begin
      chv_code code = chain_table();
      int prior[];
      prior = new[code.n];
      foreach (prior[v]) prior[v] = (chv_code_gen::pick(0, 62) - 31) / (round + 1);
      code.prepare();
      setup(code, prior);
      for (int i = 0; i < scale(6); i++) begin
        chv_job job = new();
        chv_expect exp;
        chv_result res;
        bit s[];
        int attempt = 0;
        job.tag = 8'h10 * round + i;
        job.max_iter = chv_code_gen::pick(3, 10);
        job.norm = chv_code_gen::pick(0, 3);
        job.window = chv_code_gen::pick(1, 8);
        job.seed = chv_code_gen::pick(0, 65535);
        job.prior_buffer = chv_code_gen::pick(0, 1);
        s = new[code.m];
        do begin
          chv_model model = new(code);
          foreach (s[c]) s[c] = chv_code_gen::pick(0, 1);
          res = model.decode(job, prior, s);
          attempt++;
        end while (res.sweeps < 2 && attempt < 40);
        long_jobs += res.sweeps >= 2;
        env.submit(job, exp);
        env.send_syndrome(exp, s);
      end
      env.drain();
    end
    chv_log::info($sformatf("sweep_drain: %0d jobs of two or more sweeps", long_jobs));
    if (long_jobs == 0) chv_log::error("no job on the chain table ran a second sweep");
  endtask

  // aborts stepped one cycle at a time from the end of plain BP across the launch of the first trial
  task automatic abort_launch();
    chv_code code;
    chv_job job;
    int prior[];
    bit s[];
    int plain_cycles;
    int found = 0;
    int before_trial = 0;
    int in_trial = 0;
    name = "abort_launch";

    // a search job whose first trial starts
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

    // plain BP alone places the pass summary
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
    chv_log::info($sformatf("abort case: N %0d M %0d W %0d, %s, plain BP answers %0d cycles after the syndrome",
                            code.n, code.m, code.w, job.describe(), plain_cycles));

    for (int offset = plain_cycles - 8; offset < plain_cycles + 2 * SNAPSHOTS + 24; offset++) begin
      chv_expect exp;
      int unsigned performed;
      bit [1:0] resp;
      if (offset < 1) continue;
      job.tag = 8'h82;
      env.submit(job, exp);
      env.send_syndrome(exp, s);
      exp.abort_after = -1;
      wait (exp.packet.finished);
      repeat (offset) @(posedge env.ctl.clk);
      env.axil.write(`CHV_REG_ABORT, {24'd0, job.tag}, resp, performed);
      exp.abort_cycle = performed;
      env.drain();
      if (env.last_got.status == ST_ABORTED && env.last_got.trials == 0) before_trial++;
      if (env.last_got.status == ST_ABORTED && env.last_got.trials == 1) in_trial++;
    end
    chv_log::info($sformatf("abort_launch: %0d aborts before the first trial, %0d in it", before_trial, in_trial));
    if (before_trial == 0 || in_trial == 0) chv_log::error("the aborts did not cross the launch of the first trial");
  endtask

  // The fixed terms of the cycle bound in chv_defs.vh must follow the specification's IC and RC,
  // which the testbench checks on every job.
  task automatic bound_constants();
    int sizes[2] = '{1, N_MAX};
    name = "bound_constants";
    for (int w = 1; w <= 3; w++) begin
      chv_code one_row = new(1, 1, w);
      if (one_row.ic() != 2 * w + `CHV_IC_FIXED)
        chv_log::error($sformatf("W %0d: IC is %0d, CHV_IC_FIXED gives %0d", w, one_row.ic(), 2 * w + `CHV_IC_FIXED));

      foreach (sizes[index]) begin
        int n = sizes[index];
        chv_code code = new(n, 1, w);
        int rc_from_defines = (n + LANES - 1) / LANES + w + `CHV_FINAL_FIXED + 1 + (n + 63) / 64 +
            `CHV_RC_FIXED;
        if (code.rc(0) != rc_from_defines)
          chv_log::error($sformatf("W %0d, N %0d: RC is %0d, the defines give %0d", w, n, code.rc(0), rc_from_defines));
      end
    end
  endtask

  function void cross_check(chv_job job, chv_expect exp);
    chv_model first;
    chv_model second;
    chv_search_ref reference;
    chv_result flat;
    chv_result nested;
    string lines[$];
    if (exp == null || exp.fixed != null || exp.code == null) return;
    first = new(exp.code);
    second = new(exp.code);
    reference = new(second);
    flat = first.decode(job, exp.prior, exp.synd);
    nested = reference.run(job, exp.prior, exp.synd);
    if (flat.compare(nested, lines) != 0)
      foreach (lines[i]) chv_log::error($sformatf("recursive form of the model differs: %s", lines[i]));
  endfunction
endclass
