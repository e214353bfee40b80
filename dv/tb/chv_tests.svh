class chv_tests;
  chv_env env;
  string name;
  int misses;
  string miss_names[$];

  function new(chv_env env);
    this.env = env;
  endfunction

  function bit large_build();
    return LANES == 64;
  endfunction

  // jobs per test, fewer in the large build
  function int scale(int count);
    return large_build() ? (count + 1) / 2 : count;
  endfunction

  function chv_code_gen small_gen();
    chv_code_gen gen = new();
    if (!gen.randomize()) chv_log::error("code generator randomize failed");
    return gen;
  endfunction

  task automatic new_code(chv_code_gen gen);
    chv_code code = gen.build();
    env.load_table(code);
    env.commit(code);
    if (env.code == null) chv_log::error("random table was refused by the check pass");
  endtask

  function chv_job plain_job(bit [7:0] tag);
    chv_job job = new();
    if (!job.randomize()) chv_log::error("job randomize failed");
    job.tag = tag;
    return job;
  endfunction

  // one job with priors from the given generator and a syndrome in or out of the image
  task automatic run_job(chv_job job, chv_prior_gen pgen, int error_pct, bit random_synd,
                         output chv_expect exp, input bit load = 1);
    int prior[];
    bit e[];
    bit s[];
    if (load) begin
      pgen.build(env.code.n, prior);
      env.load_priors(job.prior_buffer, prior);
    end
    make_syndrome(env.code, error_pct, random_synd, e, s);
    env.submit(job, exp);
    if (exp.fixed == null) env.send_syndrome(exp, s);
  endtask

  task automatic random_jobs(int count, int error_pct, bit overlap);
    chv_prior_gen pgen = new();
    for (int i = 0; i < count; i++) begin
      chv_job job = plain_job(i);
      chv_expect exp;
      if (!pgen.randomize()) chv_log::error("prior randomize failed");
      if (!overlap) env.drain();
      run_job(job, pgen, error_pct, chv_code_gen::pick(0, 4) == 0, exp);
    end
    env.drain();
  endtask

  task automatic smoke();
    chv_code_gen gen = small_gen();
    gen.n = 24;
    gen.m = 12;
    new_code(gen);
    random_jobs(4, 5, 0);
  endtask

  task automatic zero_syndrome();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    new_code(gen);
    for (int i = 0; i < scale(6); i++) begin
      chv_job job = plain_job(8'h40 + i);
      chv_expect exp;
      int prior[];
      bit s[];
      if (!pgen.randomize()) chv_log::error("prior randomize failed");
      pgen.flip_pct = 0;
      pgen.build(env.code.n, prior);
      foreach (prior[v]) if (prior[v] < 0) prior[v] = 0;
      env.load_priors(job.prior_buffer, prior);
      s = new[env.code.m];
      foreach (s[c]) s[c] = 0;
      env.submit(job, exp);
      env.send_syndrome(exp, s);
    end
    env.drain();
  endtask

  task automatic saturated_erasures();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    new_code(gen);
    for (int i = 0; i < scale(8); i++) begin
      chv_job job = plain_job(i);
      chv_expect exp;
      if (!pgen.randomize() with { erase_pct inside {[10:20]}; strength inside {[20:31]}; })
        chv_log::error("prior randomize failed");
      run_job(job, pgen, 10, 0, exp);
    end
    env.drain();
  endtask

  task automatic backpressure();
    chv_code_gen gen = small_gen();
    gen.n = large_build() ? 200 : 150;
    gen.m = 60;
    new_code(gen);
    env.knobs.sink_stall_pct = 80;
    random_jobs(scale(8), 8, 1);
    if (!env.cov.hits.exists("backpressure during correction"))
      chv_log::error("no result was stalled during its correction");
  endtask

  task automatic back_to_back();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    new_code(gen);
    env.knobs.quiet();
    for (int i = 0; i < scale(10); i++) begin
      chv_job job = plain_job(i);
      chv_expect exp;
      job.prior_buffer = i % 2;
      if (!pgen.randomize()) chv_log::error("prior randomize failed");
      run_job(job, pgen, 5, 0, exp);
    end
    env.drain();
  endtask

  task automatic layer_hazard();
    chv_code_gen gen = small_gen();
    gen.layer_pct = 100;
    gen.reuse_pct = 80;
    gen.idle_pct = 0;
    gen.n = 20;
    new_code(gen);
    random_jobs(scale(6), 5, 1);
  endtask

  task automatic search_random();
    for (int round = 0; round < 3; round++) begin
      chv_code_gen gen = small_gen();
      chv_prior_gen pgen = new();
      if (!env.knobs.randomize()) chv_log::error("knobs randomize failed");
      new_code(gen);
      for (int i = 0; i < scale(6); i++) begin
        chv_job job = new();
        chv_expect exp;
        job.search_allowed = 1;
        if (!job.randomize() with { depth > 0; k > 0; budget > 0; }) chv_log::error("job randomize failed");
        job.tag = i;
        if (!pgen.randomize()) chv_log::error("prior randomize failed");
        run_job(job, pgen, 15, 0, exp);
      end
      env.drain();
    end
  endtask

  task automatic abort_decoding();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    new_code(gen);
    for (int i = 0; i < scale(6); i++) begin
      chv_job job = plain_job(8'h90 + i);
      chv_expect exp;
      int unsigned performed;
      bit [1:0] resp;
      job.max_iter = 200;
      if (!pgen.randomize()) chv_log::error("prior randomize failed");
      run_job(job, pgen, 30, 1, exp);
      exp.abort_after = -1;
      wait (exp.packet.finished);
      repeat (chv_code_gen::pick(0, 4 * env.code.ic())) @(posedge env.ctl.clk);
      env.axil.write(`CHV_REG_ABORT, {24'd0, job.tag}, resp, performed);
      exp.abort_cycle = performed;
      env.drain();
    end
  endtask

  task automatic random_plain();
    for (int round = 0; round < 3; round++) begin
      chv_code_gen gen = small_gen();
      if (!env.knobs.randomize()) chv_log::error("knobs randomize failed");
      new_code(gen);
      random_jobs(scale(6), chv_code_gen::pick(0, 15), 1);
    end
  endtask

  // smallest two-row tables found by the model
  function chv_code tiny_code(int n);
    chv_code code = new(n, 2, 2);
    bit used[int];
    for (int r = 0; r < 2; r++) begin
      int weight = chv_code_gen::pick(1, n);
      used.delete();
      code.set_desc(r, 0, r, weight);
      for (int j = 0; j < weight; j++) begin
        int v;
        do v = chv_code_gen::pick(0, n - 1); while (used.exists(v));
        used[v] = 1;
        code.set_slot(r, j, v);
      end
    end
    code.layer_end[0] = 1;
    return code;
  endfunction

  task automatic late_flip(bit second);
    chv_code code;
    chv_job job;
    int prior[];
    bit s[];
    int found_sweep = 0;
    // fewest variables first, so the table found is the smallest
    for (int attempt = 0; attempt < 300000 && found_sweep == 0; attempt++) begin
      chv_model model;
      int n = 1 + attempt / 100000;
      code = tiny_code(n);
      code.prepare();
      model = new(code);
      job = new();
      job.norm = chv_code_gen::pick(0, 3);
      job.seed = chv_code_gen::pick(0, 65535);
      job.tag = 8'h5a;
      prior = new[n];
      foreach (prior[v]) prior[v] = chv_code_gen::pick(0, 62) - 31;
      s = new[2];
      foreach (s[c]) s[c] = chv_code_gen::pick(0, 1);
      if (!second) begin
        chv_result res;
        job.max_iter = 1;
        res = model.decode(job, prior, s);
        if (res.status == ST_SUCCESS && res.parity_pass && res.late_last > 0) found_sweep = 1;
      end else begin
        model.start_job(job, prior, s);
        for (int k = 1; k <= 3; k++) begin
          model.sweep(k == 1, job.norm, job.window, 0);
          if (k > 1 && model.sweep_x == 0 || model.sweep_u == 0) break;
          if (model.sweep_fast == 0 && model.sweep_late > 0 && !code.satisfies(model.hard, s)) begin
            found_sweep = k;
            break;
          end
        end
        job.max_iter = found_sweep;
      end
    end
    if (found_sweep == 0) begin
      chv_log::error("no table shows the late-flip case");
      return;
    end
    if (second) begin
      chv_model model = new(code);
      chv_result res = model.decode(job, prior, s);
      if (res.status == ST_SUCCESS && res.sweeps == found_sweep && res.iterations == found_sweep)
        chv_log::error("model reports success for the sweep that a late flip broke");
      if (found_sweep == 1 && res.best_u == 0)
        chv_log::error("model best U leaves out the late flip");
    end
    chv_log::info($sformatf("late-flip table: N %0d, rows of weight %0d and %0d, sweep %0d, %s",
                            code.n, code.desc_wt(0, 0), code.desc_wt(1, 0), found_sweep, job.describe()));
    env.load_table(code);
    env.commit(code);
    env.load_priors(0, prior);
    begin
      chv_expect exp;
      job.prior_buffer = 0;
      env.submit(job, exp);
      env.send_syndrome(exp, s);
      env.drain();
    end
  endtask

  task automatic errors_basic();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    chv_code good;
    chv_expect exp;
    chv_expect older;
    chv_job job;
    bit [31:0] data;
    bit [31:0] refused_before;
    bit [31:0] stray_before;
    int bad;
    bit e[];
    bit s[];

    void'(pgen.randomize());

    // registers
    env.expect_reg(`CHV_REG_ID, 32'hffffffff, `CHV_ID_VALUE, "ID");
    env.expect_reg(`CHV_REG_BUILD0, 32'hffffffff, {16'(M_MAX), 16'(N_MAX)}, "BUILD0");
    env.expect_reg(`CHV_REG_BUILD1, 32'h0fffffff, {4'(SNAPSHOTS), 8'(LANES), 16'(E_MAX)}, "BUILD1");
    env.expect_reg(`CHV_REG_BUILD2, 32'hffffffff, {4'(JOBQ_DEPTH), 4'(HIST), 8'(K_MAX), 16'(W_MAX)}, "BUILD2");
    env.expect_reg(`CHV_REG_JOB_ITER, 32'hffffffff, 32'h14, "JOB_ITER reset");
    env.expect_reg(`CHV_REG_JOB_SEARCH, 32'hffffffff, 32'h00080000, "JOB_SEARCH reset");
    env.expect_reg(`CHV_REG_CODE_STATUS, 32'h00ff0003, 32'h00010000, "CODE_STATUS reset");
    env.reg_read(12'h0fc, data, 2'b10);
    if (data != 0) chv_log::error("unmapped register read data not zero");
    env.reg_write(12'h0f0, 32'h1, 2'b10);
    env.reg_write(`CHV_REG_ID, 32'h1);
    env.expect_reg(`CHV_REG_ID, 32'hffffffff, `CHV_ID_VALUE, "ID after write");
    env.axi.read(20'h00040, 3, bad);
    if (bad != 0) chv_log::error("s_axi read burst not answered with zero data and SLVERR");

    // not committed
    job = plain_job(8'h01);
    env.submit(job, exp);
    env.drain();

    // every commit fault, then a job rejected with it
    gen.n = 40;
    gen.m = 70;
    good = gen.build();
    for (int fault = 0; fault < 10; fault++) begin
      chv_code bad_code = chv_selftest::base_table();
      int reg_n = -1;
      case (fault)
        0: reg_n = 0;
        1: bad_code.set_desc(1, 0, 1, 0);
        2: begin
          bad_code.set_desc(0, 0, 0, 2, 0);
          bad_code.set_desc(0, 1, 0, 2);
        end
        3: bad_code.set_desc(1, 0, 2, 2);
        4: bad_code.set_desc(1, 0, 0, 2);
        5: bad_code.set_slot(1, 1, 16'h8003);
        6: begin
          bad_code.n = LANES + 4;
          bad_code.set_slot(1, 1, LANES + 1);
        end
        7: bad_code.layer_end[0] = 0;
        8: begin
          int per_row = LANES / MAX_WEIGHT;
          int rows = E_MAX / LANES + 1;
          bad_code = new(N_MAX, rows * per_row, rows);
          for (int r = 0; r < rows; r++) begin
            for (int d = 0; d < per_row; d++) bad_code.set_desc(r, d, r * per_row + d, MAX_WEIGHT);
            for (int j = 0; j < LANES; j++) bad_code.set_slot(r, j, j);
            bad_code.layer_end[r] = 1;
          end
        end
        default: bad_code.m = 3;
      endcase
      env.load_table(bad_code);
      env.commit(bad_code, reg_n);
      job = plain_job(8'h10 + fault);
      env.submit(job, exp);
      env.drain();
    end

    env.load_table(good);
    env.commit(good);
    begin
      int prior[];
      pgen.build(good.n, prior);
      env.load_priors(0, prior);
      pgen.build(good.n, prior);
      env.load_priors(1, prior);
    end

    // settings out of range
    for (int i = 0; i < 6; i++) begin
      job = plain_job(8'h20 + i);
      case (i)
        0: job.max_iter = 0;
        1: job.depth = SNAPSHOTS + 1;
        2: job.k = K_MAX + 1;
        3: job.window = 0;
        4: job.window = HIST + 1;
        default: begin
          job.depth = 1;
          job.k = 2;
          job.budget = 3;
          job.trial_iter = 0;
        end
      endcase
      env.submit(job, exp);
    end
    env.drain();

    // full queue: four waiting jobs, the fifth is refused
    env.reg_read(`CHV_REG_CNT_REFUSED, refused_before);
    begin
      chv_expect waiting[$];
      bit synds[4][];
      for (int i = 0; i < JOBQ_DEPTH; i++) begin
        job = plain_job(8'h30 + i);
        job.prior_buffer = 0;
        env.submit(job, exp);
        waiting.push_back(exp);
      end
      env.expect_reg(`CHV_REG_STATUS, 32'h10, 32'h10, "queue full");
      job = plain_job(8'h3f);
      env.submit(job, exp, 1);
      env.expect_reg(`CHV_REG_CNT_REFUSED, 32'hffffffff, refused_before + 1, "refused submit count");
      env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h8, 32'h8, "refused interrupt bit");
      foreach (waiting[i]) begin
        make_syndrome(env.code, 5, 0, e, s);
        env.send_syndrome(waiting[i], s);
      end
      env.drain();
    end

    // packets of the wrong length
    for (int i = 0; i < 3; i++) begin
      chv_packet packet;
      job = plain_job(8'h50 + i);
      env.submit(job, exp);
      make_syndrome(env.code, 5, 0, e, s);
      packet = new(job.tag, s, env.code.m);
      case (i)
        0: packet.last_beat = packet.words.size() - 2;
        1: packet.bitcount = env.code.m + 1;
        default: packet.last_beat = packet.words.size() + 1;
      endcase
      exp.fixed = chv_model::rejected(job.tag, ERR_SYND_LENGTH);
      env.attach_syndrome(exp, s, packet);
      env.cov.packet(3, packet.last_beat + 1);
      env.drain();
    end

    // stray tag, then the real packet
    env.reg_read(`CHV_REG_CNT_STRAY, stray_before);
    job = plain_job(8'h60);
    env.submit(job, exp);
    make_syndrome(env.code, 5, 0, e, s);
    begin
      chv_packet stray = new(8'h61, s, env.code.m);
      env.source.queue.push_back(stray);
      env.cov.packet(1, stray.words.size());
    end
    env.send_syndrome(exp, s);
    env.drain();
    env.expect_reg(`CHV_REG_CNT_STRAY, 32'hffffffff, stray_before + 1, "stray packet count");

    // a packet for the younger job rejects the older one
    job = plain_job(8'h70);
    env.submit(job, older);
    older.fixed = chv_model::rejected(job.tag, ERR_SYND_MISSING);
    older.check_bound = 0;
    job = plain_job(8'h71);
    env.submit(job, exp);
    make_syndrome(env.code, 5, 0, e, s);
    env.send_syndrome(exp, s);
    env.cov.packet(2, (env.code.m + 63) / 64);
    env.drain();

    // an aborted waiting job, whose packet is drained
    job = plain_job(8'h80);
    env.submit(job, exp);
    env.reg_write(`CHV_REG_ABORT, 32'h80);
    exp.fixed = chv_model::aborted_early(8'h80);
    exp.check_bound = 0;
    make_syndrome(env.code, 5, 0, e, s);
    begin
      chv_packet late = new(8'h80, s, env.code.m);
      env.source.queue.push_back(late);
    end

    // the next job is unaffected
    job = plain_job(8'h81);
    env.submit(job, exp);
    make_syndrome(env.code, 5, 0, e, s);
    env.send_syndrome(exp, s);
    env.drain();

    // writes and a commit request while a job waits
    job = plain_job(8'h85);
    job.prior_buffer = 0;
    env.submit(job, exp);
    begin
      bit [63:0] data_beats[$];
      bit [7:0] strb[$];
      bit [1:0] resp;
      int prior[];
      data_beats.push_back({$urandom, $urandom});
      strb.push_back(8'hff);
      env.axi.write(chv_code::row_addr(0), data_beats, strb, resp);
      if (resp != 2'b10) chv_log::error("table write while a job waits not answered with SLVERR");
      env.axi.write(`CHV_AXI_PRIOR0_BASE, data_beats, strb, resp);
      if (resp != 2'b10) chv_log::error("write to the prior buffer of a waiting job not answered with SLVERR");
      pgen.build(good.n, prior);
      env.load_priors(1, prior);
      env.reg_read(`CHV_REG_CNT_REFUSED, refused_before);
      env.reg_write(`CHV_REG_CODE_COMMIT, good.w);
      env.expect_reg(`CHV_REG_CODE_STATUS, 32'h103, 32'h102, "commit request while a job waits");
      env.expect_reg(`CHV_REG_CNT_REFUSED, 32'hffffffff, refused_before + 1, "refused commit count");
    end
    make_syndrome(env.code, 5, 0, e, s);
    env.send_syndrome(exp, s);
    env.drain();

    // syndrome timeout after 256 cycles
    env.reg_write(`CHV_REG_SYND_TIMEOUT, 1);
    job = plain_job(8'h82);
    env.submit(job, exp);
    exp.fixed = chv_model::rejected(8'h82, ERR_SYND_TIMEOUT);
    exp.check_bound = 0;
    begin
      int unsigned submitted_at = exp.submit_cycle;
      env.drain();
      if (env.last_result_cycle - submitted_at < 256)
        chv_log::error($sformatf("SYND_TIMEOUT rejection after %0d cycles, limit 256", env.last_result_cycle - submitted_at));
    end
    env.reg_write(`CHV_REG_SYND_TIMEOUT, 0);

    // completion records and interrupt bits
    for (int i = 0; i < COMPLQ_DEPTH + 1; i++) env.reg_read(`CHV_REG_COMPL, data);
    if (data[31]) chv_log::error("COMPL still valid after reading the whole queue");
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h1f);
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h1f, 32'h0, "IRQ_STATUS after clearing");
    job = plain_job(8'h83);
    env.submit(job, exp);
    make_syndrome(env.code, 0, 0, e, s);
    env.send_syndrome(exp, s);
    job = plain_job(8'h84);
    job.window = 0;
    env.submit(job, exp);
    env.drain();
    env.reg_read(`CHV_REG_COMPL, data);
    if (data[31] != 1 || data[7:0] != 8'h83 || data[23:16] != 0 || data[11:8] > ST_INVALID)
      chv_log::error($sformatf("first completion record %08h", data));
    env.reg_read(`CHV_REG_COMPL, data);
    if (data != {1'b1, 7'd0, ERR_SETTINGS, 4'd0, 4'(ST_REJECTED), 8'h84})
      chv_log::error($sformatf("second completion record %08h", data));
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h5, 32'h5, "done and error interrupt bits");
    if (env.ctl.irq) chv_log::error("irq high with every interrupt disabled");
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h4);
    repeat (2) @(posedge env.ctl.clk);
    if (!env.ctl.irq) chv_log::error("irq low with the error bit set and enabled");
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h4);
    repeat (2) @(posedge env.ctl.clk);
    if (env.ctl.irq) chv_log::error("irq still high after the error bit was cleared");
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h0);

    // bad bursts write nothing
    begin
      bit [63:0] data_beats[$];
      bit [7:0] strb[$];
      bit [1:0] resp;
      data_beats.push_back(64'h1);
      strb.push_back(8'hff);
      env.axi.write(20'h00000, data_beats, strb, resp, 2'b00);
      if (resp != 2'b10) chv_log::error("FIXED burst not answered with SLVERR");
      env.axi.write(20'h00000, data_beats, strb, resp, 2'b01, 3'd2);
      if (resp != 2'b10) chv_log::error("4-byte burst not answered with SLVERR");
      env.axi.write(20'h80000 + N_MAX, data_beats, strb, resp);
      if (resp != 2'b10) chv_log::error("prior write above N_MAX not answered with SLVERR");
      env.axi.write(20'h00000 + 3 * LANES + 8, data_beats, strb, resp);
      if (resp != 2'b10 && LANES > 8) chv_log::error("reserved table write not answered with SLVERR");
    end
  endtask

  task automatic reset_traffic(ref bit request_reset);
    chv_code_gen gen = small_gen();
    new_code(gen);
    fork
      random_jobs(4, 5, 1);
      begin
        repeat (chv_code_gen::pick(200, 2000)) @(posedge env.ctl.clk);
      end
    join_any
    disable fork;
    request_reset = 1;
    env.forget();
    wait (request_reset == 0);

    // accesses on every port from the first cycle after reset
    env.knobs.quiet();
    begin
      chv_packet stray;
      bit e[];
      bit s[];
      int bad;
      bit [31:0] id;
      chv_code code = gen.build();
      code.prepare();
      make_syndrome(code, 5, 0, e, s);
      stray = new(8'hee, s, code.m);
      env.source.queue.push_back(stray);
      fork
        env.reg_read(`CHV_REG_ID, id);
        begin
          env.axi.read(20'h00100, 2, bad);
          if (bad != 0) chv_log::error("s_axi read after reset not answered with zero data and SLVERR");
        end
        env.load_table(code);
      join
      if (id != `CHV_ID_VALUE) chv_log::error("ID read after reset");
      env.commit(code);
    end
    random_jobs(scale(4), 5, 1);
  endtask

  // case files written by the generator
  task automatic read_case_table(string path, output chv_code code);
    int fd = $fopen(path, "r");
    string line;
    int n;
    int m;
    int w;
    int e;
    int lanes;
    code = null;
    if (fd == 0) begin
      chv_log::error($sformatf("cannot open %s", path));
      return;
    end
    void'($fgets(line, fd));
    void'($fscanf(fd, "%d %d %d %d %d", n, m, w, e, lanes));
    if (lanes != LANES) chv_log::error($sformatf("%s is for %0d lanes", path, lanes));
    code = new(n, m, w);
    for (int r = 0; r < w; r++) begin
      int layer_end;
      int ndesc;
      int total = 0;
      void'($fscanf(fd, "%d %d", layer_end, ndesc));
      code.layer_end[r] = layer_end;
      for (int d = 0; d < ndesc; d++) begin
        int check;
        int weight;
        void'($fscanf(fd, "%d %d", check, weight));
        code.set_desc(r, d, check, weight);
        total += weight;
      end
      for (int j = 0; j < total; j++) begin
        int v;
        void'($fscanf(fd, "%d", v));
        code.set_slot(r, j, v);
      end
    end
    $fclose(fd);
  endtask

  function bit read_words(int fd, int count, int bits, output bit out[]);
    out = new[bits];
    for (int i = 0; i < count; i++) begin
      bit [63:0] word;
      if ($fscanf(fd, "%h", word) != 1) return 0;
      for (int b = 0; b < 64 && 64 * i + b < bits; b++) out[64*i+b] = word[b];
    end
    return 1;
  endfunction

  task automatic run_case(string case_name, string label, int max_jobs, bit with_results, ref real utilization);
    string dir = {"dv/tests/cases/", case_name, "/"};
    string suffix = large_build() ? "_l64" : "_l16";
    chv_code code;
    int fd;
    string line;
    int n;
    int m;
    int count;
    int max_iter;
    int norm;
    int prior[];
    bit [31:0] slots_before;
    bit [31:0] cycles_before;
    bit [31:0] slots_after;
    bit [31:0] cycles_after;
    bit [31:0] sweeps_after;
    bit [31:0] jobs_after;
    bit [31:0] failed_after;
    string jobs_path;
    string out_path;

    utilization = -1.0;
    read_case_table({dir, "table", suffix, ".txt"}, code);
    if (code == null) return;
    jobs_path = {dir, "jobs_", label, suffix, ".txt"};
    fd = $fopen(jobs_path, "r");
    if (fd == 0) begin
      jobs_path = {dir, "jobs_", label, ".txt"};
      fd = $fopen(jobs_path, "r");
    end
    if (fd == 0) begin
      chv_log::error($sformatf("cannot open the jobs file of %s %s", case_name, label));
      return;
    end
    env.load_table(code);
    env.commit(code);
    if (env.code == null) return;

    void'($fgets(line, fd));
    void'($fscanf(fd, "%d %d %d %d %d", n, m, count, max_iter, norm));
    void'($fscanf(fd, "%s", line));
    prior = new[n];
    foreach (prior[v]) void'($fscanf(fd, "%d", prior[v]));
    env.load_priors(0, prior);
    env.load_priors(1, prior);

    out_path = $sformatf("build/results/%s_%s_%s.txt", case_name, label, BUILD);
    if (with_results) begin
      void'($system("mkdir -p build/results"));
      env.results_fd = $fopen(out_path, "w");
      if (env.results_fd == 0) chv_log::error($sformatf("cannot write %s (is build/results missing?)", out_path));
    end
    env.submitted = 0;
    env.reg_write(`CHV_REG_CNT_CLEAR, 1);
    env.model_sweeps = 0;
    env.model_slots = 0;
    env.model_parity_passes = 0;
    env.model_failed = 0;

    for (int k = 0; k < count && k < max_jobs; k++) begin
      chv_job job = new();
      chv_expect exp;
      int index;
      int words;
      string field;
      bit s[];
      bit e[];
      void'($fscanf(fd, "%s %d %s %d", line, index, field, words));
      if (!read_words(fd, words, m, s)) chv_log::error("bad syndrome line");
      void'($fscanf(fd, "%s %d", line, words));
      if (!read_words(fd, words, n, e)) chv_log::error("bad error line");
      void'($fgets(line, fd));
      job.tag = index;
      job.max_iter = max_iter;
      job.norm = norm;
      job.prior_buffer = k % 2;
      job.depth = 0;
      job.k = 0;
      job.budget = 0;
      env.submit(job, exp);
      env.send_syndrome(exp, s);
    end
    env.drain();
    $fclose(fd);
    if (env.results_fd != 0) $fclose(env.results_fd);
    env.results_fd = 0;

    env.reg_read(`CHV_REG_PERF_SLOTS, slots_after);
    env.reg_read(`CHV_REG_PERF_CYCLES, cycles_after);
    env.reg_read(`CHV_REG_PERF_SWEEPS, sweeps_after);
    env.reg_read(`CHV_REG_CNT_JOBS, jobs_after);
    env.reg_read(`CHV_REG_CNT_FAILED, failed_after);
    if (jobs_after != env.submitted || failed_after != env.model_failed)
      chv_log::error($sformatf("%s %s: CNT_JOBS %0d and CNT_FAILED %0d, expected %0d and %0d", case_name, label,
                               jobs_after, failed_after, env.submitted, env.model_failed));
    if (sweeps_after != env.model_sweeps)
      chv_log::error($sformatf("%s %s: PERF_SWEEPS %0d, the jobs' sweeps add up to %0d", case_name, label,
                               sweeps_after, env.model_sweeps));
    if (longint'(slots_after) != longint'(sweeps_after) * env.code.edges)
      chv_log::error($sformatf("%s %s: PERF_SLOTS %0d, PERF_SWEEPS %0d times %0d edges", case_name, label,
                               slots_after, sweeps_after, env.code.edges));
    if (slots_after != env.model_slots)
      chv_log::error($sformatf("%s %s: PERF_SLOTS %0d, sweeps times edges give %0d", case_name, label,
                               slots_after, env.model_slots));
    utilization = cycles_after == 0 ? 0.0 : real'(slots_after) / (real'(LANES) * real'(cycles_after));
    $display("measured %s %s: lane utilization %0.3f (slots %0d, cycles %0d), worst cycle-bound use %0.3f",
             case_name, label, utilization, slots_after, cycles_after, env.worst_bound);
    if (with_results) begin
      $display("results written to %s", out_path);
      rate_target(jobs_path, out_path, {dir, "table", suffix, ".txt"});
    end
  endtask

  // failure-rate ratio from the Python reference
  task automatic rate_target(string jobs_path, string out_path, string table_path);
    string rate_path = {out_path, ".rate"};
    string command = $sformatf("python3 dv/py/fp_rate.py --table %s %s %s > %s 2>&1", table_path, jobs_path,
                               out_path, rate_path);
    int fd;
    string line;
    real ratio = -1.0;
    if ($system(command) != 0) begin
      chv_log::error($sformatf("failure-rate script failed: %s", command));
      return;
    end
    fd = $fopen(rate_path, "r");
    while (fd != 0 && !$feof(fd)) begin
      string word;
      int at;
      void'($fgets(line, fd));
      at = find(line, "ratio ");
      if (at >= 0 && find(line, "syndrome") >= 0) begin
        word = line.substr(at + 6, line.len() - 1);
        ratio = word.atoreal();
      end
    end
    if (fd != 0) $fclose(fd);
    if (ratio < 0.0) begin
      chv_log::error($sformatf("no syndrome failure ratio in %s", rate_path));
      return;
    end
    $display("measured %s: syndrome failure ratio %0.3f", out_path, ratio);
    target($sformatf("failure-rate ratio %0.3f above 1.25 for %s", ratio, out_path), ratio <= 1.25);
  endtask

  static function int find(string text, string part);
    for (int i = 0; i + part.len() <= text.len(); i++)
      if (text.substr(i, i + part.len() - 1) == part) return i;
    return -1;
  endfunction

  function void target(string what, bit met);
    if (!met) begin
      misses++;
      miss_names.push_back(what);
    end
  endfunction

  function void print_targets();
    if (miss_names.size() == 0) $display("TARGET MISSES: none");
    else begin
      $display("TARGET MISSES:");
      foreach (miss_names[i]) $display("  %s", miss_names[i]);
    end
  endfunction

  task automatic window_r10(string case_name, string label);
    real utilization;
    run_case(case_name, label, large_build() ? 40 : 80, 0, utilization);
    target($sformatf("lane utilization %0.3f below 0.75 on %s", utilization, case_name), utilization >= 0.75);
    target("cycle bound", env.bound_misses == 0);
    print_targets();
  endtask

  task automatic cases_plain(string cases, string labels, int max_jobs);
    string case_list[$];
    string label_list[$];
    split(cases, case_list);
    split(labels, label_list);
    foreach (case_list[c]) begin
      foreach (label_list[l]) begin
        real utilization;
        run_case(case_list[c], label_list[l], max_jobs, 1, utilization);
        if (case_list[c].substr(0, 1) == "bb" && utilization >= 0.0)
          target($sformatf("lane utilization %0.3f below 0.75 on %s %s", utilization, case_list[c], label_list[l]),
                 utilization >= 0.75);
      end
    end
    target("cycle bound", env.bound_misses == 0);
    print_targets();
  endtask

  static function void split(string text, ref string out[$]);
    int start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (i > start) out.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction
endclass
