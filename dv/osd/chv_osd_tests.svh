class osd_gen;
  // random columns packed from edge offset, pads of the last pointer beat random
  static function osd_table random_table(int n, int m, int max_weight, int offset = 0, int edge_budget = E_MAX);
    osd_table t = new();
    int e = offset;
    bit used[];
    for (int k = 0; k < offset; k++) t.chk[k] = $urandom;
    used = new[m];
    for (int j = 0; j < n; j++) begin
      int room = edge_budget - e - (n - j - 1);
      int w = osd_knobs::pick(0, max_weight < m ? max_weight : m);
      if (w > room) w = room > 0 ? room : 0;
      t.ptr[j] = e;
      foreach (used[c]) used[c] = 0;
      for (int k = 0; k < w; k++) begin
        int c;
        do c = osd_knobs::pick(0, m - 1); while (used[c]);
        used[c] = 1;
        t.chk[e++] = c;
      end
    end
    t.ptr[n] = e;
    for (int k = n + 1; k < 4 * ((n + 4) / 4); k++) t.ptr[k] = $urandom;
    for (int k = e; k < 4 * ((e + 3) / 4); k++) t.chk[k] = $urandom;
    t.n = n;
    t.m = m;
    t.e = e;
    return t;
  endfunction

  // syndrome of a random error, soft values that favour it, random pads
  static function void random_job(osd_table t, int kind, output bit [63:0] beats[$]);
    bit error[] = new[t.n];
    bit syndrome[] = new[64 * t.syndrome_beats()];
    int weight = osd_knobs::pick(0, 12);
    int noise = osd_knobs::pick(0, 3);
    bit [7:0] values[] = new[8 * t.soft_beats()];
    for (int k = 0; k < weight; k++) error[osd_knobs::pick(0, t.n - 1)] = 1;
    for (int j = 0; j < t.n; j++)
      if (error[j]) for (int k = t.ptr[j]; k < t.ptr[j+1]; k++) syndrome[t.chk[k]] ^= 1'b1;
    for (int c = t.m; c < syndrome.size(); c++) syndrome[c] = $urandom;
    for (int k = 0; k < noise; k++) syndrome[osd_knobs::pick(0, t.m - 1)] ^= 1'b1;
    foreach (values[j]) begin
      int value;
      case (kind)
        0: value = $urandom;
        1: value = error[j] ? -osd_knobs::pick(0, 40) : osd_knobs::pick(20, 127);
        2: value = error[j] ? osd_knobs::pick(0, 30) : osd_knobs::pick(-10, 127);
        3: value = osd_knobs::pick(0, 3) == 0 ? -128 : (error[j] ? -20 : 20);
        default: value = osd_knobs::pick(-6, 6);
      endcase
      if (j >= t.n) value = $urandom;
      values[j] = value;
    end
    beats.delete();
    for (int b = 0; b < t.syndrome_beats(); b++) begin
      bit [63:0] word;
      for (int i = 0; i < 64; i++) word[i] = syndrome[64*b + i];
      beats.push_back(word);
    end
    for (int b = 0; b < t.soft_beats(); b++) begin
      bit [63:0] word;
      for (int i = 0; i < 8; i++) word[8*i +: 8] = values[8*b + i];
      beats.push_back(word);
    end
  endfunction

  static function void random_settings(output int threshold, output int limit, output int lambda);
    threshold = osd_knobs::pick(0, 3) == 0 ? osd_knobs::pick(0, 127) : 127;
    case (osd_knobs::pick(0, 9))
      0: limit = C_MAX;
      1: limit = osd_knobs::pick(1, 8);
      2: limit = osd_knobs::pick(0, 1) ? 0 : osd_knobs::pick(C_MAX + 1, 255);
      default: limit = osd_knobs::pick(1, C_MAX);
    endcase
    case (osd_knobs::pick(0, 9))
      0: lambda = 0;
      1: lambda = 8;
      2: lambda = 16;
      3: lambda = osd_knobs::pick(17, 31);
      default: lambda = osd_knobs::pick(0, 16);
    endcase
    if (osd_knobs::pick(0, 9) == 0 && lambda > 16) lambda = 16;
  endfunction
endclass

class osd_tests;
  osd_env env;
  virtual osd_ctl_if ctl;

  function new(osd_env env, virtual osd_ctl_if ctl);
    this.env = env;
    this.ctl = ctl;
  endfunction

  task automatic jobs_on(osd_table t, int count, bit keep_settings = 0);
    for (int k = 0; k < count; k++) begin
      bit [63:0] beats[$];
      int threshold, limit, lambda;
      if (!keep_settings && osd_knobs::pick(0, 2) == 0) begin
        osd_gen::random_settings(threshold, limit, lambda);
        env.set_settings(threshold, limit, lambda);
      end
      osd_gen::random_job(t, osd_knobs::pick(0, 4), beats);
      env.send(env.make_job(beats));
      while (env.source.jobs.num() > 2) @(posedge ctl.clk);
    end
  endtask

  task automatic smoke();
    osd_table t = osd_gen::random_table(61, 29, 5, 2);
    env.load_and_commit(t);
    env.set_settings(127, C_MAX, 8);
    jobs_on(t, 20, 1);
    env.drain();
    env.check_counters();
  endtask

  // largest table first, so later tables leave old pad content behind
  task automatic random_tables(int tables, int jobs);
    env.knobs.ready_pct = 80;
    for (int k = 0; k < tables; k++) begin
      int n = k == 0 ? N_MAX - osd_knobs::pick(0, 3) : osd_knobs::pick(1, N_MAX / (k + 1));
      int m = k == 0 ? M_MAX - osd_knobs::pick(0, 5) : osd_knobs::pick(1, M_MAX / (k + 1));
      osd_table t = osd_gen::random_table(n, m, osd_knobs::pick(1, WEIGHT_MAX), osd_knobs::pick(0, 9));
      env.load_and_commit(t);
      osd_log::info($sformatf("table %0d: N %0d M %0d E %0d", k, t.n, t.m, t.e));
      if (env.sb.state == TABLE_COMMITTED) jobs_on(t, jobs);
      env.drain();
    end
    env.check_counters();
  endtask

  task automatic cases(string name);
    string path = {"dv/tests/cases/", name, ".txt"};
    int fd = $fopen(path, "r");
    string word;
    int n, m, e, count, shots, bp_failures, bp_logical;
    int commit_codes[4];
    osd_table t = new();
    int bp_jobs, compared;
    int words_per_vector;
    bit [63:0] truth_words[$];
    bit [63:0] logical_words[$];
    int logical_count, figure_lines;
    int run_job[$], run_key[$], run_tag[$];
    int resolved[int], logical[int], failed[int];
    if (fd == 0) begin
      osd_log::error($sformatf("case file %s is missing", path));
      return;
    end
    do void'($fscanf(fd, "%s", word)); while (word != "osd" && !$feof(fd));
    void'($fscanf(fd, "%d %d %d %d", n, m, e, count));
    void'($fscanf(fd, "%s %d %d %d", word, shots, bp_failures, bp_logical));
    void'($fscanf(fd, "%s %d %d %d %d", word, commit_codes[0], commit_codes[1], commit_codes[2], commit_codes[3]));
    void'($fscanf(fd, "%s", word));
    for (int j = 0; j <= n; j++) void'($fscanf(fd, "%d", t.ptr[j]));
    void'($fscanf(fd, "%s", word));
    for (int k = 0; k < e; k++) void'($fscanf(fd, "%d", t.chk[k]));
    t.n = n;
    t.m = m;
    t.e = e;
    words_per_vector = (n + 63) / 64;
    env.sb.received.delete();
    env.sb.keep_packets = 1;
    env.knobs.ready_pct = 90;
    env.load_table(t, n <= N_MAX && e <= E_MAX);
    env.commit(n, m, e);
    if (env.sb.committed.error_code != commit_codes[BUILD == "large" ? 0 : 2])
      osd_log::error($sformatf("%s: commit code 0x%02h, the file gives 0x%02h", name, env.sb.committed.error_code,
                               commit_codes[BUILD == "large" ? 0 : 2]));
    for (int k = 0; k < count; k++) begin
      int index, source, runs;
      bit [63:0] beats[$];
      bit [63:0] word64;
      string field;
      void'($fscanf(fd, "%s %d %d %s", word, index, source, field));
      if (word != "job" || field != "s") begin
        osd_log::error($sformatf("%s: bad job %0d", name, k));
        break;
      end
      for (int b = 0; b < (m + 63) / 64; b++) begin
        void'($fscanf(fd, "%h", word64));
        beats.push_back(word64);
      end
      void'($fscanf(fd, "%s", word));
      for (int b = 0; b < (n + 7) / 8; b++) begin
        void'($fscanf(fd, "%h", word64));
        beats.push_back(word64);
      end
      void'($fscanf(fd, "%s", word));
      for (int b = 0; b < (n + 63) / 64; b++) begin
        void'($fscanf(fd, "%h", word64));
        if (source == 1) truth_words.push_back(word64);
      end
      void'($fscanf(fd, "%s %d", word, runs));
      if (source == 1) bp_jobs++;
      for (int r = 0; r < runs; r++) begin
        int threshold, limit, lambda;
        int fields[2][12];
        bit [63:0] corrections[2][$];
        osd_job job;
        osd_result mine;
        int b_index = BUILD == "large" ? 0 : 1;
        void'($fscanf(fd, "%s %d %d %d", word, threshold, limit, lambda));
        for (int b = 0; b < 2; b++) begin
          void'($fscanf(fd, "%s", word));
          for (int f = 0; f < 12; f++) void'($fscanf(fd, "%d", fields[b][f]));
          void'($fscanf(fd, "%s", word));
          for (int w = 0; w < (n + 63) / 64; w++) begin
            void'($fscanf(fd, "%h", word64));
            corrections[b].push_back(word64);
          end
        end

        // the model against the other reference
        job = env.make_job(beats);
        job.settings = new();
        job.settings.threshold = threshold;
        job.settings.column_limit = limit;
        job.settings.lambda = lambda;
        job.table_state = env.sb.table_now();
        mine = env.sb.model.run(job);
        begin
          int theirs[12] = fields[b_index];
          int ours[12] = '{mine.status, mine.error_code, mine.candidate, mine.cost, mine.columns_used, mine.rank,
                           mine.rows, mine.list_length, mine.candidates, mine.eligible, mine.order, mine.bound};
          bit same = ours == theirs;
          if (mine.has_correction) begin
            foreach (mine.correction[w]) if (mine.correction[w] != corrections[b_index][w]) same = 0;
          end else
            for (int w = 0; w < corrections[b_index].size(); w++) if (corrections[b_index][w] != 0) same = 0;
          compared++;
          if (!same)
            osd_log::error($sformatf("%s job %0d run %0d: model %s, Python reference %p", name, k, r, mine.show(), theirs));
        end

        run_job.push_back(source == 1 ? bp_jobs - 1 : -1);
        run_key.push_back(256 * limit + lambda);
        run_tag.push_back(job.tag);
        env.set_settings(threshold, limit, lambda);
        begin
          int sent = env.source.sent;
          env.send(job);
          while (env.source.sent == sent) @(posedge ctl.clk);
        end
      end
    end

    // logical operators of the window
    word = "";
    void'($fscanf(fd, "%s", word));
    if (word == "logical") begin
      void'($fscanf(fd, "%d", logical_count));
      for (int l = 0; l < logical_count; l++) begin
        bit [63:0] word64;
        void'($fscanf(fd, "%s", word));
        for (int w = 0; w < words_per_vector; w++) begin
          void'($fscanf(fd, "%h", word64));
          logical_words.push_back(word64);
        end
      end
      word = "";
      void'($fscanf(fd, "%s", word));
    end
    env.drain();
    env.sb.keep_packets = 0;
    osd_log::info($sformatf("%s: %0d runs compared with the Python reference", name, compared));
    if (compared == 0) osd_log::error($sformatf("%s: no run read", name));

    // outcome of every plain-BP failure from the packet the block sent
    if (env.sb.received.size() != run_job.size())
      osd_log::error($sformatf("%s: %0d result packets for %0d runs", name, env.sb.received.size(), run_job.size()));
    else
      foreach (run_job[r]) begin
        osd_packet packet = env.sb.received[r];
        int key = run_key[r];
        if (packet.beats[0][7:0] != run_tag[r])
          osd_log::error($sformatf("%s: packet %0d has tag %0d, run sent tag %0d", name, r, packet.beats[0][7:0], run_tag[r]));
        if (run_job[r] < 0) continue;
        if (!resolved.exists(key)) begin
          resolved[key] = 0;
          logical[key] = 0;
          failed[key] = 0;
        end
        if (packet.beats[0][11:8] != ST_SUCCESS || !packet.beats[0][12] || packet.beats.size() != 2 + words_per_vector)
          failed[key]++;
        else begin
          bit odd = 0;
          for (int l = 0; l < logical_count && !odd; l++) begin
            bit parity = 0;
            for (int w = 0; w < words_per_vector; w++)
              parity ^= ^((packet.beats[2+w] ^ truth_words[words_per_vector * run_job[r] + w]) &
                          logical_words[words_per_vector * l + w]);
            odd = parity;
          end
          if (odd) logical[key]++;
          else resolved[key]++;
        end
      end
    env.sb.received.delete();

    // figures against the reference's own counts
    while (word == "figure") begin
      int limit, lambda, counts[2][3], key;
      void'($fscanf(fd, "%d %d", limit, lambda));
      for (int b = 0; b < 2; b++) void'($fscanf(fd, "%s %d %d %d", word, counts[b][0], counts[b][1], counts[b][2]));
      key = 256 * limit + lambda;
      if (!resolved.exists(key)) begin
        osd_log::error($sformatf("%s: no plain-BP failure run at C %0d lambda %0d", name, limit, lambda));
      end else begin
        int b = BUILD == "large" ? 0 : 1;
        int total = resolved[key] + logical[key] + failed[key];
        $display("FIGURES %s build %s C %0d lambda %0d shots %0d bp_fail %0d bp_logical %0d resolved %0d/%0d logical %0d failed %0d ler_bp %.5f ler_osd %.5f",
                 name, BUILD, limit, lambda, shots, bp_failures, bp_logical, resolved[key], total, logical[key],
                 failed[key], real'(bp_failures + bp_logical) / shots,
                 real'(bp_logical + logical[key] + failed[key]) / shots);
        if (total != bp_failures || logical_count == 0)
          osd_log::error($sformatf("%s: %0d plain-BP failure runs at C %0d lambda %0d and %0d logicals, the file gives %0d failures",
                                   name, total, limit, lambda, logical_count, bp_failures));
        if (resolved[key] != counts[b][0] || logical[key] != counts[b][1] || failed[key] != counts[b][2])
          osd_log::error($sformatf("%s C %0d lambda %0d: resolved %0d logical %0d failed %0d, the Python reference gives %0d %0d %0d",
                                   name, limit, lambda, resolved[key], logical[key], failed[key],
                                   counts[b][0], counts[b][1], counts[b][2]));
      end
      figure_lines++;
      word = "";
      void'($fscanf(fd, "%s", word));
    end
    $fclose(fd);
    if (word != "") osd_log::error($sformatf("%s: unexpected %s after the jobs", name, word));
    if (bp_jobs > 0 && figure_lines == 0) osd_log::error($sformatf("%s: plain-BP failures but no figure line", name));
    env.check_counters();
  endtask

  task automatic reset(int cycles);
    @(posedge ctl.clk);
    ctl.rst_n <= 0;
    repeat (cycles) @(posedge ctl.clk);
    ctl.rst_n <= 1;
  endtask

  task automatic job_now(osd_table t, int kind = 1);
    bit [63:0] beats[$];
    osd_gen::random_job(t, kind, beats);
    env.send(env.make_job(beats));
  endtask

  task automatic wait_sent(int count);
    while (env.source.sent < count) @(posedge ctl.clk);
  endtask

  function osd_table full_table();
    osd_table t = new();
    bit used[] = new[M_MAX];
    for (int j = 0; j < N_MAX; j++) begin
      t.ptr[j] = 4 * j;
      foreach (used[c]) used[c] = 0;
      for (int k = 0; k < 4; k++) begin
        int c;
        do c = osd_knobs::pick(0, M_MAX - 1); while (used[c]);
        used[c] = 1;
        t.chk[4*j + k] = c;
      end
    end
    t.ptr[N_MAX] = E_MAX;
    t.n = N_MAX;
    t.m = M_MAX;
    t.e = E_MAX;
    return t;
  endfunction

  task automatic commit_dims();
    osd_table t = full_table();
    int values_n[] = '{0, N_MAX, N_MAX + 1, N_MAX + 9, 16'hFFFF};
    int values_m[] = '{0, M_MAX, M_MAX + 1, M_MAX + 70, 16'hFFFF};
    int values_e[] = '{0, E_MAX, E_MAX + 1, E_MAX + 100, 16'hFFFF};
    env.set_settings(127, C_MAX, 4);
    env.load_and_commit(t);
    jobs_on(t, 3, 1);
    env.drain();
    foreach (values_n[i]) begin
      env.commit(values_n[i], M_MAX, E_MAX);
      job_now(t);
    end
    foreach (values_m[i]) begin
      env.commit(N_MAX, values_m[i], E_MAX);
      job_now(t);
    end
    foreach (values_e[i]) begin
      env.commit(N_MAX, M_MAX, values_e[i]);
      job_now(t);
    end
    env.drain();
    env.commit(N_MAX, M_MAX, E_MAX);
    jobs_on(t, 2, 1);
    env.drain();
    env.check_counters();
  endtask

  // one table per fault code, each followed by a job that carries the code
  task automatic commit_faults();
    osd_table good = osd_gen::random_table(45, 40, 8, 3);
    env.set_settings(127, C_MAX, 8);
    for (int fault = 0; fault < 7; fault++) begin
      osd_table t = osd_gen::random_table(45, 40, 8, 3);
      int table_e = t.e;
      int j;
      do j = osd_knobs::pick(0, t.n - 2); while (t.weight(j) < 2);
      case (fault)
        0: t.ptr[j+1] = t.ptr[j] - 1;
        1: t.ptr[j+1] = t.e + 1;
        2: table_e = t.e + 1;
        3: t.chk[t.ptr[j] + 1] = osd_knobs::pick(0, 1) ? t.m : 16'hFFFF;
        4: t.chk[t.ptr[j] + 1] = t.chk[t.ptr[j]];
        5: begin
          t = osd_gen::random_table(45, 40, 8, 3);
          for (int k = 0; k < 17; k++) t.chk[t.e + k] = k;
          t.ptr[t.n] = t.e + 17;
          t.e += 17;
          table_e = t.e;
          if (osd_knobs::pick(0, 1)) begin
            t.ptr[t.n] = t.e - 1;
            t.e -= 1;
            table_e = t.e;
          end
        end
        default: t.ptr[0] = t.ptr[1] + 1;
      endcase
      env.load_table(t);
      env.commit(t.n, t.m, table_e);
      osd_log::info($sformatf("fault %0d: code 0x%02h at %0d", fault, env.sb.committed.error_code, env.sb.committed.error_loc));
      job_now(t);
      env.drain();
    end

    // refused while a job is in the block, table beats refused too
    env.load_and_commit(good);
    env.knobs.ready_pct = 0;
    env.knobs.max_stall = 0;
    job_now(good);
    while (env.sb.in_block == 0) @(posedge ctl.clk);
    osd_log::info("commit request with a job in the block");
    env.write_reg(REG_CONTROL, 32'h1);
    if (!env.sb.refused_flag) osd_log::error("commit request during a job was not judged refused by the scoreboard");
    env.load_table(good, 0);
    begin
      bit [31:0] value;
      env.read_reg(REG_TABLE_STATUS, value);
    end
    env.knobs.ready_pct = 100;
    env.drain();
    env.commit(good.n, good.m, good.e);
    osd_log::info("table beats while the pass runs");

    // table beats while the pass runs
    begin
      osd_table big = full_table();
      bit [31:0] status, location;
      bit [1:0] resp;
      bit [63:0] data[$];
      bit [7:0] strb[$];
      env.load_table(big);
      env.write_reg(REG_TABLE_N, N_MAX);
      env.write_reg(REG_TABLE_M, M_MAX);
      env.write_reg(REG_TABLE_E, E_MAX);
      env.write_reg(REG_CONTROL, 32'h3);
      osd_log::info("commit and abort requested");
      data.push_back(64'h0);
      strb.push_back(8'h00);
      env.axi.write(20'h10000, data, strb, resp);
      if (resp != 2'b10) osd_log::error("table beat during the check pass was not refused");
      osd_log::info("table beat answered");
      env.write_reg(REG_CONTROL, 32'h1);
      for (int guard = 0; guard < 5000; guard++) begin
        env.read_reg(REG_TABLE_STATUS, status);
        if (status[1:0] != TABLE_CHECKING) break;
      end
      env.read_reg(REG_TABLE_ERR_LOC, location);
      env.sb.pass_ended(status, location, ctl.cycle);
      osd_log::info("check pass ended");
      jobs_on(big, 2, 1);
      osd_log::info("jobs queued");
      env.drain();
    end
    osd_log::info("rewrite after commit");

    // rewrite after commit, one beat without strobes, then a job
    env.load_and_commit(good);
    begin
      bit [1:0] resp;
      bit [63:0] data[$];
      bit [7:0] strb[$];
      data.push_back(64'h0);
      strb.push_back(8'h00);
      env.axi.write(20'h00000, data, strb, resp);
    end
    job_now(good);
    env.drain();

    osd_log::info("bursts");
    // a read burst, bursts of the wrong kind, and addresses out of the regions
    env.axi.read(20'h00000, 5, 4'h3);
    env.axi.read(20'h10008, 1, 4'h9);
    begin
      bit [1:0] resp;
      bit [63:0] data[$];
      bit [7:0] strb[$];
      data = '{64'h1, 64'h2};
      strb = '{8'hff, 8'hff};
      env.axi.write(20'h00000, data, strb, resp, 3'd2, 2'd1, 4'h5);
      env.axi.write(20'h00000, data, strb, resp, 3'd3, 2'd0, 4'h6);
      env.axi.write(20'h00000, data, strb, resp, 3'd3, 2'd2, 4'h7);
      env.axi.write(20'(2 * N_MAX + 8), data, strb, resp);
      env.axi.write(20'h08000, data, strb, resp);
      env.axi.write(20'(20'h10000 + 2 * E_MAX - 8), data, strb, resp);
    end
    env.load_and_commit(good);
    job_now(good);
    env.drain();
    registers();
    env.check_counters();
  endtask

  // register map, unmapped offsets and the counter clear
  task automatic registers();
    bit [31:0] value;
    bit [1:0] resp;
    for (int offset = 0; offset < 12'h080; offset += 4) env.axil.read(offset[11:0], value, resp);
    env.axil.read(12'hFFC, value, resp);
    env.axil.read(12'h03D, value, resp);
    env.axil.write(12'h050, 32'h1, resp);
    env.axil.write(12'hFF0, 32'h1, resp);
    env.axil.write(REG_ID, 32'h1, resp);
    env.axil.write(REG_STATUS, 32'hffff, resp);
    env.axil.write(REG_IRQ_ENABLE, 32'hffffffff, resp);
    env.axil.read(REG_IRQ_ENABLE, value, resp);
    env.check_counters();
    env.axil.write(REG_IRQ_STATUS, 32'h5, resp);
    env.check_counters();
    env.axil.write(REG_CNT_CLEAR, 32'h0, resp);
    env.check_counters();
    env.axil.write(REG_IRQ_STATUS, 32'hf, resp);
    env.axil.write(REG_IRQ_ENABLE, 32'h0, resp);
    env.check_counters();
  endtask

  // used columns of weight 16 from offsets 1 mod 4, every h = 1
  task automatic bound_worst();
    for (int variant = 0; variant < 3; variant++) begin
      osd_table t = new();
      int rows = variant == 0 ? R_MAX : (variant == 1 ? C_MAX - 20 : R_MAX - 3);
      int rest = (E_MAX - 1 - WEIGHT_MAX * C_MAX) / (N_MAX - C_MAX);
      int e = 1;
      bit used[] = new[M_MAX];
      bit x[] = new[N_MAX];
      bit syndrome[] = new[M_MAX];
      bit [63:0] beats[$];
      if (rest > WEIGHT_MAX) rest = WEIGHT_MAX;
      t.chk[0] = 16'hFFFF;
      for (int j = 0; j < N_MAX; j++) begin
        int w = j < C_MAX ? WEIGHT_MAX : rest;
        int span = j < C_MAX ? rows : M_MAX;
        t.ptr[j] = e;
        foreach (used[c]) used[c] = 0;
        for (int k = 0; k < w; k++) begin
          int c;
          do c = osd_knobs::pick(0, span - 1); while (used[c]);
          used[c] = 1;
          t.chk[e++] = c;
        end
      end
      t.ptr[N_MAX] = e;
      t.n = N_MAX;
      t.m = M_MAX;
      t.e = e;
      env.load_and_commit(t);
      env.set_settings(127, C_MAX, 16);
      for (int shot = 0; shot < 3; shot++) begin
        foreach (syndrome[c]) syndrome[c] = 0;
        for (int j = 0; j < N_MAX; j++) begin
          x[j] = j >= C_MAX ? 1'b1 : (shot == 0 ? 1'b0 : 1'(osd_knobs::pick(0, 1)));
          if (x[j]) for (int k = t.ptr[j]; k < t.ptr[j+1]; k++) syndrome[t.chk[k]] ^= 1'b1;
        end
        beats.delete();
        for (int b = 0; b < M_MAX / 64; b++) begin
          bit [63:0] word;
          for (int i = 0; i < 64; i++) word[i] = syndrome[64*b + i];
          beats.push_back(word);
        end
        for (int b = 0; b < N_MAX / 8; b++) begin
          bit [63:0] word;
          for (int i = 0; i < 8; i++) begin
            int j = 8 * b + i;
            bit [7:0] value = j < C_MAX ? 8'(-osd_knobs::pick(1, 3)) : 8'(-osd_knobs::pick(100, 128));
            word[8*i +: 8] = value;
          end
          beats.push_back(word);
        end
        env.send(env.make_job(beats));
      end
      env.drain();
    end
    env.check_counters();
  endtask

  // find a job of the wanted status by the model, under the given settings
  function bit find_job(osd_table t, int status, int threshold, int limit, int lambda, int rows_below,
                        output bit [63:0] beats[$], output int rows);
    osd_job job = new();
    job.settings = new();
    job.settings.threshold = threshold;
    job.settings.column_limit = limit;
    job.settings.lambda = lambda;
    job.table_state = env.sb.table_now();
    for (int attempt = 0; attempt < 400; attempt++) begin
      osd_result res;
      osd_gen::random_job(t, attempt % 5, job.beats);
      res = env.sb.model.run(job);
      if (res.status == status && res.rows < rows_below) begin
        beats = job.beats;
        rows = res.rows;
        return 1;
      end
    end
    return 0;
  endfunction

  // a solvable job with fewer rows right after a failed one
  task automatic after_fail();
    osd_table t = osd_gen::random_table(150, 90, 6, 1);
    int found[2];
    env.load_and_commit(t);
    for (int round = 0; round < 12; round++) begin
      bit [63:0] first[$];
      bit [63:0] second[$];
      int rows_first, rows_second;
      int status = round % 2 ? ST_UNCOVERED : ST_UNSOLVABLE;
      if (!find_job(t, status, 127, C_MAX, 8, R_MAX + 1, first, rows_first)) continue;
      if (!find_job(t, ST_SUCCESS, 127, osd_knobs::pick(8, 40), 8, rows_first, second, rows_second)) continue;
      found[round % 2]++;
      env.set_settings(127, C_MAX, 8);
      begin
        int sent = env.source.sent;
        env.send(env.make_job(first));
        while (env.source.sent == sent) @(posedge ctl.clk);
      end
      begin
        osd_job job = env.make_job(second);
        osd_result res;
        env.set_settings(127, 8, 8);
        env.send(job);
      end
      env.drain();
    end
    if (found[0] == 0 || found[1] == 0)
      osd_log::error($sformatf("pairs not found: %0d after unsolvable, %0d after uncovered", found[0], found[1]));
    env.check_counters();
  endtask

  // cycles from a CONTROL write's issue to its perform cycle
  task automatic write_latency(output int latency);
    int issued = ctl.cycle;
    env.write_reg(REG_IRQ_ENABLE, 32'h0);
    latency = env.sb.last_perform - issued;
  endtask

  task automatic abort_at(int cycle, int latency);
    while (ctl.cycle < cycle - latency) @(posedge ctl.clk);
    env.write_reg(REG_CONTROL, 32'h2);
  endtask

  task automatic check_abort_status(bit took);
    bit [31:0] value;
    env.read_reg(REG_STATUS, value);
    if (value[8] !== took) osd_log::error($sformatf("STATUS bit 8 %b, the last abort %s", value[8], took ? "took effect" : "had no effect"));
  endtask

  task automatic abort();
    osd_table t = osd_gen::random_table(300, 150, 8, 1);
    bit [63:0] beats[$];
    int rows, latency, duration, took;
    int offsets[$];
    env.knobs.axil_delay = 0;
    env.knobs.gap_pct = 0;
    env.load_and_commit(t);
    env.set_settings(127, C_MAX, 16);
    if (!find_job(t, ST_SUCCESS, 127, C_MAX, 16, R_MAX + 1, beats, rows)) begin
      osd_log::error("no solvable job found for the abort test");
      return;
    end

    // while idle
    env.write_reg(REG_CONTROL, 32'h2);
    check_abort_status(0);

    // learn the job's length, then aim at each phase
    env.send(env.make_job(beats));
    env.drain();
    duration = env.sb.last_header - env.sb.last_take;
    write_latency(latency);
    env.sb.natural_duration = duration;
    osd_log::info($sformatf("header %0d cycles after the take, write latency %0d", duration, latency));
    for (int d = -2; d <= 3; d++) offsets.push_back(d);
    for (int d = 8; d < duration - 4; d += (duration / 9 > 1 ? duration / 9 : 1)) offsets.push_back(d);
    for (int d = duration - 3; d <= duration + 6; d++) offsets.push_back(d);
    foreach (offsets[i]) begin
      int take;
      int took_before = env.sb.aborts_took;
      bit stall = offsets[i] > duration;
      env.knobs.ready_pct = stall ? 30 : 100;
      env.send(env.make_job(beats));
      while (env.sb.incoming == null) @(posedge ctl.clk);
      take = env.sb.incoming.first_cycle + beats.size();
      if (env.sb.last_out_cycle + 1 > take) take = env.sb.last_out_cycle + 1;
      if (take < CLEAR_CYCLES) take = CLEAR_CYCLES;
      abort_at(take + offsets[i], latency);
      env.drain();
      check_abort_status(env.sb.aborts_took != took_before);
    end
    env.knobs.ready_pct = 100;

    // a rejected job, and a job waiting in a buffer
    env.set_settings(127, 0, 0);
    env.send(env.make_job(beats));
    while (env.sb.expected.size() == 0) @(posedge ctl.clk);
    env.write_reg(REG_CONTROL, 32'h2);
    env.drain();
    check_abort_status(0);
    env.set_settings(127, C_MAX, 16);
    env.send(env.make_job(beats));
    env.send(env.make_job(beats));
    while (env.sb.expected.size() < 2) @(posedge ctl.clk);
    env.write_reg(REG_CONTROL, 32'h2);
    env.drain();
    env.write_reg(REG_CONTROL, 32'h2);
    check_abort_status(0);
    env.send(env.make_job(beats));
    env.drain();

    osd_log::info($sformatf("abort points: idle %0d, take %0d, core %0d, before header %0d, result %0d, rejected %0d, buffered %0d, took effect %0d",
                            env.sb.abort_points[0], env.sb.abort_points[1], env.sb.abort_points[2], env.sb.abort_points[3],
                            env.sb.abort_points[4], env.sb.abort_points[5], env.sb.abort_points[6], env.sb.aborts_took));
    for (int point = 1; point < 7; point++)
      if (env.sb.abort_points[point] == 0) osd_log::error($sformatf("abort point %0d never reached", point));
    env.check_counters();
  endtask

  // 96 columns of weight 3 or 4 on 46 checks, so 64 used columns leave free columns
  function osd_table elim_end_table();
    osd_table t = new();
    int e = 1;
    bit used[] = new[46];
    t.chk[0] = $urandom;
    for (int j = 0; j < 96; j++) begin
      int w = osd_knobs::pick(3, 4);
      t.ptr[j] = e;
      foreach (used[c]) used[c] = 0;
      for (int k = 0; k < w; k++) begin
        int c;
        do c = osd_knobs::pick(0, 45); while (used[c]);
        used[c] = 1;
        t.chk[e++] = c;
      end
    end
    t.ptr[96] = e;
    for (int k = 97; k < 100; k++) t.ptr[k] = $urandom;
    for (int k = e; k < 4 * ((e + 3) / 4); k++) t.chk[k] = $urandom;
    t.n = 96;
    t.m = 46;
    t.e = e;
    return t;
  endfunction

  // columns 0 to 63 below reliability 61 form the list, a few of them in error and some decided wrong
  function void elim_end_job(osd_table t, output bit [63:0] beats[$]);
    bit error[] = new[t.n];
    bit syndrome[] = new[t.m];
    int values[] = new[t.n];
    repeat (osd_knobs::pick(3, 8)) error[osd_knobs::pick(0, 63)] = 1;
    for (int j = 0; j < t.n; j++)
      if (error[j]) for (int k = t.ptr[j]; k < t.ptr[j+1]; k++) syndrome[t.chk[k]] ^= 1'b1;
    for (int j = 0; j < t.n; j++) begin
      int rel = j < 64 ? osd_knobs::pick(1, 60) : osd_knobs::pick(100, 127);
      bit negative = error[j] ^ (j < 64 && osd_knobs::pick(0, 4) == 0);
      values[j] = negative ? -rel : rel;
    end
    pack(t, syndrome, values, beats);
  endfunction

  // C = C_u = 64, rank 46, L = 8, 37 candidates, chosen by the model
  function bit cs_job(output osd_table t, output osd_result want, output bit [63:0] beats[$]);
    for (int attempt = 0; attempt < 200; attempt++) begin
      osd_job job = new();
      t = elim_end_table();
      job.table_state = t.copy();
      job.table_state.state = TABLE_COMMITTED;
      job.settings = new();
      job.settings.threshold = 127;
      job.settings.column_limit = 64;
      job.settings.lambda = 8;
      for (int shot = 0; shot < 20; shot++) begin
        elim_end_job(t, job.beats);
        want = env.sb.model.run(job);
        if (want.status == ST_SUCCESS && want.list_length == 64 && want.columns_used == 64 && want.rank == 46 &&
            want.order == 8 && want.candidates == 37) begin
          beats = job.beats;
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // header cycle of the job without an abort, counted from the take
  task automatic header_after_take(bit [63:0] beats[$], output int duration);
    for (int run = 0; run < 2; run++) begin
      env.send(env.make_job(beats));
      env.drain();
      if (run > 0 && env.sb.last_header - env.sb.last_take != duration)
        osd_log::info($sformatf("header %0d cycles after the take on the second run, %0d on the first",
                                env.sb.last_header - env.sb.last_take, duration));
      duration = env.sb.last_header - env.sb.last_take;
    end
  endtask

  function int final_check_term(osd_table t, osd_result want);
    int cycles = C_MAX + 16;
    for (int j = 0; j < t.n; j++)
      if (want.correction[j/64][j%64] != want.hard[j/64][j%64]) cycles += t.words(j) + 2;
    return cycles;
  endfunction

  function int result_term(osd_table t);
    return (t.n + 63) / 64 + 6;
  endfunction

  // one run of the job with its abort performed offset cycles after the take
  task automatic aimed_abort(bit [63:0] beats[$], int offset, int latency, inout int missed, output int perform,
                             output bit took);
    int take;
    int took_before = env.sb.aborts_took;
    env.send(env.make_job(beats));
    while (env.sb.expected.size() == 0) @(posedge ctl.clk);
    take = env.sb.take_of(env.sb.expected[0]);
    abort_at(take + offset, latency);
    perform = env.sb.last_perform;
    if (perform != take + offset && missed++ < 5)
      osd_log::error($sformatf("abort performed %0d cycles after the take, aimed at %0d", perform - take, offset));
    env.drain();
    took = env.sb.aborts_took != took_before;
    check_abort_status(took);
  endtask

  // an abort in every cycle around the end of the elimination of one OSD-CS job
  task automatic abort_elim_end();
    osd_table t;
    osd_result want;
    bit [63:0] beats[$];
    int latency, duration, first, last, tail, missed, took, late;
    env.knobs.axil_delay = 0;
    env.knobs.gap_pct = 0;
    env.knobs.ready_pct = 100;
    if (!cs_job(t, want, beats)) begin
      osd_log::error("no OSD-CS job with C = C_u = 64, rank 46 and L = 8 found");
      return;
    end
    env.load_and_commit(t);
    env.set_settings(127, 64, 8);
    header_after_take(beats, duration);
    write_latency(latency);
    env.sb.natural_duration = duration;

    // the elimination ends before the candidates, the final check and the result, so the window starts their
    // terms before the header, and the elimination term earlier still as a margin
    tail = 2 * want.columns_used + 6 + C_MAX + want.candidates + 16 + final_check_term(t, want) + result_term(t);
    first = duration - tail > latency + 2 ? duration - tail : latency + 2;
    last = duration + 2;
    osd_log::info($sformatf("job %s, header %0d cycles after the take, aborts at %0d to %0d, write latency %0d",
                            want.show(), duration, first, last, latency));

    for (int offset = first; offset <= last; offset++) begin
      int perform;
      bit hit;
      aimed_abort(beats, offset, latency, missed, perform, hit);
      if (hit) took++;
      else late++;
    end

    osd_log::info($sformatf("%0d aborts took effect, %0d came at or after the header", took, late));
    if (took == 0 || late == 0) osd_log::error("the aborts did not fall on both sides of the header");
    env.check_counters();
  endtask

  // check c in the residual and every column on c more reliable than the rest, so that no used column touches c
  function void uncovered_job(osd_table t, output bit [63:0] beats[$]);
    bit syndrome[] = new[t.m];
    int values[] = new[t.n];
    int c = osd_knobs::pick(0, t.m - 1);
    foreach (syndrome[i]) syndrome[i] = osd_knobs::pick(0, 1);
    syndrome[c] = 1;
    for (int j = 0; j < t.n; j++) begin
      values[j] = osd_knobs::pick(0, 3) == 0 ? -osd_knobs::pick(1, 120) : osd_knobs::pick(1, 120);
      for (int k = t.ptr[j]; k < t.ptr[j+1]; k++) if (t.chk[k] == c) values[j] = 127;
    end
    pack(t, syndrome, values, beats);
  endfunction

  // an abort in every cycle around the end of the candidate search, each run followed by a rejected and an
  // uncovered job, neither of which has a final check
  task automatic abort_cs_end();
    osd_table t;
    osd_result want;
    bit [63:0] beats[$];
    bit [63:0] uncovered[$];
    bit found = 0;
    int latency, duration, first, last, spacing, missed, took, late, runs;
    env.knobs.axil_delay = 0;
    env.knobs.gap_pct = 0;
    env.knobs.ready_pct = 100;
    if (!cs_job(t, want, beats)) begin
      osd_log::error("no OSD-CS job with C = C_u = 64, rank 46 and L = 8 found");
      return;
    end
    env.load_and_commit(t);
    env.set_settings(127, 64, 8);
    for (int attempt = 0; attempt < 100 && !found; attempt++) begin
      uncovered_job(t, uncovered);
      found = predict(t, uncovered, 127, 64, 8).status == ST_UNCOVERED;
    end
    if (!found) begin
      osd_log::error("no uncovered job found");
      return;
    end
    header_after_take(beats, duration);
    write_latency(latency);
    env.sb.natural_duration = duration;

    // the search ends at most the final check and result terms before the header, and an abort reaches the core
    // within the 16 cycles in which its header must follow, so the window starts that much earlier
    first = duration - final_check_term(t, want) - result_term(t) - 16;
    if (first < latency + 2) first = latency + 2;
    last = duration + 2;

    // a final check begun by the abort would have ended, with 16 cycles to spare, before the next jobs come
    spacing = 16 + final_check_term(t, want) + result_term(t) + 16;
    osd_log::info($sformatf("job %s, header %0d cycles after the take, aborts at %0d to %0d, next jobs %0d cycles after each, write latency %0d",
                            want.show(), duration, first, last, spacing, latency));

    for (int offset = first; offset <= last; offset++) begin
      int perform;
      bit hit;
      int cut = osd_knobs::pick(1, beats.size() - 1);
      aimed_abort(beats, offset, latency, missed, perform, hit);
      if (hit) took++;
      else late++;
      while (ctl.cycle < perform + spacing) @(posedge ctl.clk);
      env.send(env.make_job(beats[0:cut-1]));
      env.drain();
      env.send(env.make_job(uncovered));
      env.drain();
      runs++;
    end

    osd_log::info($sformatf("%0d aborts took effect, %0d came at or after the header, %0d rejected and %0d uncovered jobs",
                            took, late, env.sb.status_count[ST_REJECTED], env.sb.status_count[ST_UNCOVERED]));
    if (took == 0 || late == 0) osd_log::error("the aborts did not fall on both sides of the header");
    if (env.sb.status_count[ST_REJECTED] != runs || env.sb.status_count[ST_UNCOVERED] != runs)
      osd_log::error($sformatf("%0d runs, but %0d rejected and %0d uncovered results", runs,
                               env.sb.status_count[ST_REJECTED], env.sb.status_count[ST_UNCOVERED]));
    env.check_counters();
  endtask

  // jobs from the first cycles after reset, on checks spread over the whole map
  task automatic reset_start();
    osd_table t = osd_gen::random_table(40, M_MAX - 3, 12, 2);
    env.load_and_commit(t);
    env.set_settings(127, C_MAX, 8);
    jobs_on(t, 4, 1);
    env.drain();
    for (int round = 0; round < 4; round++) begin
      reset(osd_knobs::pick(1, 6));
      fork
        begin
          bit [31:0] value;
          env.read_reg(REG_STATUS, value);
          if (ctl.cycle < CLEAR_CYCLES && !value[4])
            osd_log::error($sformatf("STATUS %h without the map clear, read back in cycle %0d", value, ctl.cycle));
        end
        env.commit(t.n, t.m, t.e);
      join
      osd_log::info($sformatf("reset %0d: committed, state %0d", round, env.sb.state));
      env.set_settings(127, C_MAX, 8);
      jobs_on(t, 6, 1);
      env.drain();
    end
    env.check_counters();
  endtask

  // resets in mid-traffic, then every port in cycle 0
  task automatic reset_traffic();
    osd_table t = osd_gen::random_table(120, 70, 8, 1);
    env.knobs.ready_pct = 60;
    env.load_and_commit(t);
    for (int round = 0; round < 9; round++) begin
      int aim = round % 4;
      fork
        begin
          if (aim == 2) env.load_table(t, 0);
          else jobs_on(t, 6);
        end
        begin
          int waited = 0;
          case (aim)
            0: while (env.sb.incoming == null && waited++ < 20000) @(posedge ctl.clk);
            1: while (env.sb.header_cycle < 0 && waited++ < 20000) @(posedge ctl.clk);
            2: while (env.sb.burst_beat < 3 && waited++ < 20000) @(posedge ctl.clk);
            default: repeat (osd_knobs::pick(1, 2000)) @(posedge ctl.clk);
          endcase
          reset(osd_knobs::pick(1, 4));
        end
      join
      while (env.source.jobs.num() > 0) begin
        osd_job dropped;
        void'(env.source.jobs.try_get(dropped));
        env.queued--;
      end

      osd_log::info($sformatf("reset %0d aimed at %0d, point %0d, resets %0d", round, aim, env.sb.cov_reset_point, ctl.resets));

      // every port in cycle 0
      fork
        begin
          bit [31:0] value;
          env.read_reg(REG_ID, value);
        end
        env.axi.read(20'h00040, 2);
        job_now(t);
      join
      env.drain();
      osd_log::info("ports after reset done");
      env.commit(t.n, t.m, t.e);
      env.load_and_commit(t);
      jobs_on(t, 3);
      env.drain();
    end
    osd_log::info($sformatf("reset points: idle %0d, s_axis %0d, s_axi %0d, m_axis %0d, clear %0d, pass %0d, core %0d",
                            env.sb.reset_points[0], env.sb.reset_points[1], env.sb.reset_points[2], env.sb.reset_points[3],
                            env.sb.reset_points[4], env.sb.reset_points[5], env.sb.reset_points[6]));
    for (int point = 1; point <= 3; point++)
      if (env.sb.reset_points[point] == 0) osd_log::error($sformatf("reset point %0d never reached", point));
    env.check_counters();
  endtask

  // stray lengths, both buffers full under backpressure, settings at first beats
  task automatic traffic();
    osd_table t = osd_gen::random_table(90, 130, 6, 0);
    int rounds = 0;
    env.load_and_commit(t);
    env.knobs.ready_pct = 15;
    env.knobs.max_stall = 30;
    env.knobs.gap_pct = 0;
    env.knobs.axil_delay = 0;
    fork
      for (int k = 0; k < 150; k++) begin
        bit [63:0] beats[$];
        osd_gen::random_job(t, osd_knobs::pick(0, 4), beats);
        case (osd_knobs::pick(0, 5))
          0: repeat (osd_knobs::pick(1, 3)) void'(beats.pop_back());
          1: repeat (osd_knobs::pick(1, 3)) beats.push_back($urandom);
          2: beats = '{beats[0]};
          default: ;
        endcase
        env.send(env.make_job(beats));
        while (env.source.jobs.num() > 3) @(posedge ctl.clk);
      end
      while (env.source.sent < env.queued) begin
        int threshold, limit, lambda;
        osd_gen::random_settings(threshold, limit, lambda);
        env.set_settings(threshold, limit, lambda);
        repeat (osd_knobs::pick(0, 12)) @(posedge ctl.clk);
      end
    join
    env.drain();
    osd_log::info($sformatf("settings written in a first-beat cycle %0d times, both buffers full %0d cycles",
                            env.sb.settings_at_first_beat, env.sb.both_full));
    if (env.sb.settings_at_first_beat == 0) osd_log::error("no settings write fell in a first-beat cycle");
    if (env.sb.both_full == 0) osd_log::error("both job buffers were never full");
    env.check_counters();
  endtask
  function void pack(osd_table t, bit syndrome[], int values[], output bit [63:0] beats[$]);
    beats.delete();
    for (int b = 0; b < t.syndrome_beats(); b++) begin
      bit [63:0] word;
      for (int i = 0; i < 64; i++) word[i] = 64 * b + i < t.m ? syndrome[64*b + i] : 1'b0;
      beats.push_back(word);
    end
    for (int b = 0; b < t.soft_beats(); b++) begin
      bit [63:0] word;
      for (int i = 0; i < 8; i++) word[8*i +: 8] = 8 * b + i < t.n ? 8'(values[8*b + i]) : 8'd0;
      beats.push_back(word);
    end
  endfunction

  function osd_result predict(osd_table t, bit [63:0] beats[$], int threshold, int limit, int lambda);
    osd_job job = new();
    job.beats = beats;
    job.settings = new();
    job.settings.threshold = threshold;
    job.settings.column_limit = limit;
    job.settings.lambda = lambda;
    job.table_state = env.sb.table_now();
    return env.sb.model.run(job);
  endfunction

  task automatic send_alone(bit [63:0] beats[$], int threshold, int limit, int lambda);
    int sent = env.source.sent;
    env.set_settings(threshold, limit, lambda);
    env.send(env.make_job(beats));
    while (env.source.sent == sent) @(posedge ctl.clk);
  endtask

  // check 0 on columns 0 to 3 only, columns 4 and 5 alike on checks 70 and 71, check 79 on none
  function osd_table cover_table();
    osd_table t = new();
    int e = 0;
    for (int j = 0; j < 96; j++) begin
      t.ptr[j] = e;
      if (j < 4) begin
        t.chk[e++] = 0;
        t.chk[e++] = 1 + j;
      end else if (j < 6) begin
        t.chk[e++] = 70;
        t.chk[e++] = 71;
      end else begin
        int first = osd_knobs::pick(5, 69);
        int second = 5 + (first - 5 + osd_knobs::pick(1, 64)) % 65;
        t.chk[e++] = first;
        t.chk[e++] = second;
        if (osd_knobs::pick(0, 1)) begin
          int third;
          do third = osd_knobs::pick(5, 69); while (third == first || third == second);
          t.chk[e++] = third;
        end
      end
    end
    t.ptr[96] = e;
    for (int k = 97; k < 100; k++) t.ptr[k] = $urandom;
    t.n = 96;
    t.m = 80;
    t.e = e;
    return t;
  endfunction

  // a failed job with many rows, then one whose only uncovered check the first job's columns covered
  task automatic stale_cover();
    osd_table t = cover_table();
    int found[4];
    string names[4] = '{"uncovered after uncovered", "uncovered after unsolvable", "success after uncovered",
                        "success after unsolvable"};
    env.load_and_commit(t);
    for (int round = 0; round < 16; round++) begin
      bit syndrome[] = new[t.m];
      int values[] = new[t.n];
      bit [63:0] first[$];
      bit [63:0] second[$];
      osd_result want_first, want_second;
      bit unsolvable = round % 2;
      bit solvable_next = (round / 2) % 2;

      // first job, columns 0 to 5 least reliable
      for (int j = 0; j < t.n; j++) values[j] = j < 6 ? 0 : (j <= 40 ? osd_knobs::pick(1, 20) : osd_knobs::pick(21, 127));
      repeat (osd_knobs::pick(1, 4)) begin
        int j = osd_knobs::pick(6, 40);
        for (int k = t.ptr[j]; k < t.ptr[j+1]; k++) syndrome[t.chk[k]] ^= 1'b1;
      end
      if (unsolvable) syndrome[70] = 1;
      else syndrome[79] = 1;
      pack(t, syndrome, values, first);
      want_first = predict(t, first, 127, C_MAX, 4);

      // second job, columns 0 to 3 above the threshold
      foreach (syndrome[c]) syndrome[c] = 0;
      if (solvable_next) begin
        for (int j = 0; j < t.n; j++) values[j] = j >= 6 && j < 14 ? osd_knobs::pick(1, 8) : 127;
        repeat (osd_knobs::pick(1, 3)) begin
          int j = osd_knobs::pick(6, 13);
          for (int k = t.ptr[j]; k < t.ptr[j+1]; k++) syndrome[t.chk[k]] ^= 1'b1;
        end
        pack(t, syndrome, values, second);
        want_second = predict(t, second, 126, 8, 4);
      end else begin
        for (int j = 0; j < t.n; j++) values[j] = j < 4 ? 127 : (j <= 40 ? osd_knobs::pick(1, 20) : osd_knobs::pick(21, 127));
        repeat (osd_knobs::pick(0, 3)) begin
          int j = osd_knobs::pick(6, 40);
          for (int k = t.ptr[j]; k < t.ptr[j+1]; k++) syndrome[t.chk[k]] ^= 1'b1;
        end
        syndrome[0] = 1;
        pack(t, syndrome, values, second);
        want_second = predict(t, second, 126, C_MAX, 4);
      end

      if (want_first.status == (unsolvable ? ST_UNSOLVABLE : ST_UNCOVERED) && want_first.rows > 16 &&
          (solvable_next ? want_second.status == ST_SUCCESS && want_second.rows < want_first.rows :
                           want_second.status == ST_UNCOVERED))
        found[2 * solvable_next + unsolvable]++;
      send_alone(first, 127, C_MAX, 4);
      if (solvable_next) send_alone(second, 126, 8, 4);
      else send_alone(second, 126, C_MAX, 4);
      env.drain();
    end
    foreach (found[i]) begin
      osd_log::info($sformatf("%s: %0d", names[i], found[i]));
      if (found[i] == 0) osd_log::error($sformatf("no case of %s", names[i]));
    end
    env.check_counters();
  endtask

  // STATUS, IRQ_STATUS and the counters read while jobs, aborts and clears go on
  task automatic poll();
    osd_table t = osd_gen::random_table(120, 70, 6, 1);
    bit done = 0;
    env.load_and_commit(t);
    env.write_reg(REG_IRQ_ENABLE, 32'hf);
    env.sb.watch = 1;
    env.knobs.ready_pct = 50;
    env.knobs.max_stall = 20;
    fork
      begin
        jobs_on(t, 80);
        env.drain();
        done = 1;
      end
      while (!done) begin
        bit [31:0] value;
        int choice = osd_knobs::pick(0, 59);
        if (choice == 0) env.write_reg(REG_CONTROL, 32'h2);
        else if (choice <= 2) env.write_reg(REG_IRQ_STATUS, osd_knobs::pick(0, 15));
        else if (choice <= 4) env.write_reg(REG_IRQ_ENABLE, osd_knobs::pick(0, 15));
        else if (choice <= 6) env.write_reg(REG_CNT_CLEAR, 32'h0);
        else if (choice <= 16) env.read_reg(REG_IRQ_STATUS, value);
        else if (choice <= 22) env.read_reg(REG_CNT_JOBS_IN, value);
        else if (choice <= 28) env.read_reg(REG_CNT_JOBS_OUT, value);
        else if (choice <= 31) env.read_reg(REG_CNT_DRAINED, value);
        else if (choice <= 34) env.read_reg(REG_CNT_FAILED, value);
        else env.read_reg(REG_STATUS, value);
      end
    join
    env.sb.watch = 0;
    osd_log::info($sformatf("%0d reads in flight, irq checked in %0d cycles, STATUS bits 0 to 3 and 8 seen %0d %0d %0d %0d %0d, counts seen %0d",
                            env.sb.polls, env.sb.irq_checks, env.sb.poll_seen[0], env.sb.poll_seen[1], env.sb.poll_seen[2],
                            env.sb.poll_seen[3], env.sb.poll_seen[8], env.sb.count_seen));
    foreach (env.sb.poll_seen[b])
      if (b inside {0, 1, 2, 3, 8} && env.sb.poll_seen[b] == 0) osd_log::error($sformatf("no STATUS read showed bit %0d set", b));
    if (env.sb.count_seen == 0) osd_log::error("no counter read in flight was above zero");
    if (env.sb.irq_checks == 0) osd_log::error("irq never checked");
    env.write_reg(REG_IRQ_STATUS, 32'hf);
    env.check_counters();
  endtask

  // a read and a write of the same register presented in one cycle, with the read expected first
  task automatic read_write_together(bit [11:0] read_addr, bit [11:0] write_addr, bit [31:0] data, bit [31:0] earlier);
    bit [31:0] value;
    virtual osd_axil_if vif = env.axil.vif;
    env.axil.lock.get();
    env.sb.quiet_reads = 1;
    @(posedge ctl.clk);
    vif.araddr <= read_addr;
    vif.arvalid <= 1;
    vif.rready <= 1;
    vif.awaddr <= write_addr;
    vif.awvalid <= 1;
    vif.wdata <= data;
    vif.wstrb <= 4'hf;
    vif.wvalid <= 1;
    vif.bready <= 1;
    fork
      begin
        do @(posedge ctl.clk); while (!(vif.arvalid && vif.arready));
        vif.arvalid <= 0;
        do @(posedge ctl.clk); while (!(vif.rvalid && vif.rready));
        value = vif.rdata;
        vif.rready <= 0;
      end
      begin
        do @(posedge ctl.clk); while (!(vif.awvalid && vif.awready));
        vif.awvalid <= 0;
      end
      begin
        do @(posedge ctl.clk); while (!(vif.wvalid && vif.wready));
        vif.wvalid <= 0;
      end
      begin
        do @(posedge ctl.clk); while (!(vif.bvalid && vif.bready));
        vif.bready <= 0;
      end
    join
    env.axil.lock.put();
    if (value !== earlier)
      osd_log::error($sformatf("read of 0x%03h with a write of 0x%03h waiting: %h, the value before the write is %h",
                               read_addr, write_addr, value, earlier));
  endtask

  task automatic wait_pass();
    bit [31:0] status, location;
    int guard = 0;
    if (env.sb.pending == null) return;
    do begin
      env.read_reg(REG_TABLE_STATUS, status);
      guard++;
    end while (status[1:0] == TABLE_CHECKING && guard < 5000);
    env.read_reg(REG_TABLE_ERR_LOC, location);
    env.sb.pass_ended(status, location, ctl.cycle);
  endtask

  task automatic axil_order();
    osd_table t = osd_gen::random_table(200, 120, 8, 1);
    bit [63:0] beats[$];
    int rows, both = 0;
    env.knobs.axil_delay = 0;
    env.load_and_commit(t);
    env.set_settings(127, C_MAX, 16);
    jobs_on(t, 6, 1);
    env.drain();

    // read first, for registers the write changes
    for (int round = 0; round < 4; round++) begin
      osd_settings other = new();
      other.threshold = osd_knobs::pick(0, 127);
      other.column_limit = osd_knobs::pick(1, C_MAX);
      other.lambda = osd_knobs::pick(0, 16);
      read_write_together(REG_SETTINGS, REG_SETTINGS, other.word(), env.sb.settings.word());
      read_write_together(REG_IRQ_ENABLE, REG_IRQ_ENABLE, osd_knobs::pick(0, 15), env.sb.irq_enable);
      read_write_together(REG_TABLE_N, REG_TABLE_N, osd_knobs::pick(0, 16'hffff), env.sb.table_n);
      read_write_together(REG_IRQ_STATUS, REG_IRQ_STATUS, 32'hf, env.sb.irq_status);
      read_write_together(REG_CNT_JOBS_IN, REG_CNT_CLEAR, 32'h0, env.sb.cnt_in);
      env.check_counters();
      env.set_settings(127, C_MAX, 16);
      jobs_on(t, 2, 1);
      env.drain();
    end

    // commit and abort in one write, idle, then with a job in the core
    env.write_reg(REG_TABLE_N, t.n);
    env.write_reg(REG_CONTROL, 32'h3);
    wait_pass();
    check_abort_status(0);
    if (env.sb.state != TABLE_COMMITTED) osd_log::error("commit with abort while idle did not commit");
    if (!find_job(t, ST_SUCCESS, 127, C_MAX, 16, R_MAX + 1, beats, rows)) begin
      osd_log::error("no solvable job found");
      return;
    end
    for (int round = 0; round < 4; round++) begin
      int took = env.sb.aborts_took;
      env.send(env.make_job(beats));
      while (env.sb.expected.size() == 0) @(posedge ctl.clk);
      repeat (osd_knobs::pick(2, 40)) @(posedge ctl.clk);
      if (env.sb.header_cycle >= 0) osd_log::info("header already presented");
      env.write_reg(REG_CONTROL, 32'h3);
      env.drain();
      check_abort_status(env.sb.aborts_took != took);
      if (env.sb.aborts_took != took && env.sb.refused_flag) both++;
      env.check_counters();
    end
    osd_log::info($sformatf("commit refused and abort taken in one write: %0d", both));
    if (both == 0) osd_log::error("no write both refused a commit and aborted a job");
    env.write_reg(REG_CONTROL, 32'h1);
    wait_pass();
    env.check_counters();
  endtask

  // single, pair and tied winners by the model from soft values near one another
  task automatic candidates();
    osd_table t = osd_gen::random_table(48, 24, 4, 0);
    int found[3];
    env.load_and_commit(t);
    for (int attempt = 0; attempt < 4000 && (found[0] < 6 || found[1] < 6 || found[2] < 6); attempt++) begin
      bit syndrome[] = new[t.m];
      int values[] = new[t.n];
      bit [63:0] beats[$];
      osd_result want;
      int spread = osd_knobs::pick(0, 2) == 0 ? 0 : osd_knobs::pick(1, 60);
      int lambda = osd_knobs::pick(2, 16);
      int kind;
      for (int j = 0; j < t.n; j++) values[j] = 10 + osd_knobs::pick(0, spread);
      repeat (osd_knobs::pick(1, 4)) begin
        int j = osd_knobs::pick(0, t.n - 1);
        for (int k = t.ptr[j]; k < t.ptr[j+1]; k++) syndrome[t.chk[k]] ^= 1'b1;
      end
      pack(t, syndrome, values, beats);
      want = predict(t, beats, 127, C_MAX, lambda);
      if (want.status != ST_SUCCESS) continue;
      kind = env.sb.model.tied ? 2 : env.sb.model.chosen_kind - 1;
      if (kind < 0 || found[kind] >= 6) continue;
      found[kind]++;
      send_alone(beats, 127, C_MAX, lambda);
    end
    env.drain();
    osd_log::info($sformatf("successes chosen single %0d, pair %0d, tied %0d", env.sb.chosen_count[1], env.sb.chosen_count[2],
                            env.sb.tie_count));
    if (env.sb.chosen_count[1] == 0) osd_log::error("no success chose a single");
    if (env.sb.chosen_count[2] == 0) osd_log::error("no success chose a pair");
    if (env.sb.tie_count == 0) osd_log::error("no success with a tie of cost");
    env.check_counters();
  endtask

  // register write with both valids raised in cycle at
  task automatic write_at(bit [11:0] addr, bit [31:0] data, int at);
    virtual osd_axil_if vif = env.axil.vif;
    env.axil.lock.get();
    while (ctl.cycle < at - 1) @(posedge ctl.clk);
    vif.awaddr <= addr;
    vif.awvalid <= 1;
    vif.wdata <= data;
    vif.wstrb <= 4'hf;
    vif.wvalid <= 1;
    vif.bready <= 1;
    fork
      begin
        do @(posedge ctl.clk); while (!(vif.awvalid && vif.awready));
        vif.awvalid <= 0;
      end
      begin
        do @(posedge ctl.clk); while (!(vif.wvalid && vif.wready));
        vif.wvalid <= 0;
      end
    join
    do @(posedge ctl.clk); while (!(vif.bvalid && vif.bready));
    vif.bready <= 0;
    env.axil.lock.put();
  endtask

  task automatic expect_irq(string what);
    bit [31:0] value;
    repeat (4) @(posedge ctl.clk);
    env.read_reg(REG_IRQ_STATUS, value);
    if (value !== 32'(env.sb.irq_status)) osd_log::error($sformatf("%s: IRQ_STATUS %h, expected %h", what, value, env.sb.irq_status));
    if (ctl.irq !== |(env.sb.irq_status & env.sb.irq_enable))
      osd_log::error($sformatf("%s: irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", what, ctl.irq, env.sb.irq_status,
                               env.sb.irq_enable));
  endtask

  task automatic interrupts();
    osd_table t = osd_gen::random_table(100, 60, 6, 1);
    bit [63:0] beats[$];
    int rows, latency, issue;
    virtual osd_stream_if m_vif = env.sink.vif;
    env.knobs.axil_delay = 0;
    env.knobs.gap_pct = 0;
    env.load_and_commit(t);
    if (!find_job(t, ST_SUCCESS, 127, C_MAX, 4, R_MAX + 1, beats, rows)) begin
      osd_log::error("no solvable job found");
      return;
    end
    env.sb.watch = 1;

    // each bit by its event, alone in IRQ_ENABLE, then cleared
    for (int bit_number = 0; bit_number < 4; bit_number++) begin
      env.write_reg(REG_IRQ_STATUS, 32'hf);
      env.write_reg(REG_IRQ_ENABLE, 1 << bit_number);
      expect_irq("cleared");

      // done
      send_alone(beats, 127, C_MAX, 4);
      env.drain();
      expect_irq("done");

      // error and done by a rejected job
      send_alone(beats, 127, 0, 4);
      env.drain();
      expect_irq("error");

      // refused while a job is in the block
      env.set_settings(127, C_MAX, 4);
      env.send(env.make_job(beats));
      while (env.sb.in_block == 0) @(posedge ctl.clk);
      env.write_reg(REG_CONTROL, 32'h1);
      env.drain();
      expect_irq("refused");

      // commit
      env.write_reg(REG_CONTROL, 32'h1);
      wait_pass();
      expect_irq("commit");

      // clear the enabled bit alone, then the rest
      env.write_reg(REG_IRQ_STATUS, 1 << bit_number);
      expect_irq("enabled bit cleared");
      env.write_reg(REG_IRQ_STATUS, 32'hf);
      expect_irq("all cleared");
    end

    // write latency with the bus idle
    env.write_reg(REG_IRQ_ENABLE, 32'hf);
    issue = ctl.cycle + 8;
    write_at(REG_IRQ_STATUS, 32'h0, issue);
    latency = env.sb.last_perform - issue;
    osd_log::info($sformatf("write performed %0d cycles after its valid", latency));

    // last result beat and a clear of done or error in one cycle, aimed around the perform cycle
    env.knobs.manual_ready = 1;
    m_vif.tready <= 0;
    for (int round = 0; round < 10; round++) begin
      int offset = round % 5 - 2;
      bit rejected = round >= 5;
      int target = rejected ? 2 : 0;
      int last_beat;
      env.write_reg(REG_IRQ_STATUS, 32'hf);
      env.set_settings(127, rejected ? 0 : C_MAX, 4);
      env.send(env.make_job(beats));
      while (env.sb.header_cycle < 0) @(posedge ctl.clk);

      // every beat but the last, one per two cycles so the monitor has counted it
      while (env.sb.expected.size() > 0 && env.sb.out_beats.size() + 1 < env.sb.expected[0].result.beats()) begin
        m_vif.tready <= 1;
        @(posedge ctl.clk);
        m_vif.tready <= 0;
        @(posedge ctl.clk);
      end
      issue = ctl.cycle + 6;
      last_beat = issue + latency + offset;
      fork
        write_at(REG_IRQ_STATUS, 1 << target, issue);
        begin
          while (ctl.cycle < last_beat - 1) @(posedge ctl.clk);
          m_vif.tready <= 1;
          @(posedge ctl.clk);
          m_vif.tready <= 0;
        end
      join
      env.drain();
      expect_irq("event and clear");
    end
    env.knobs.manual_ready = 0;
    env.sb.watch = 0;
    osd_log::info($sformatf("clears in the cycle of their event: done %0d, error %0d", env.sb.same_cycle_clears[0],
                            env.sb.same_cycle_clears[2]));
    if (env.sb.same_cycle_clears[0] == 0) osd_log::error("no clear of done in the cycle of a last beat");
    if (env.sb.same_cycle_clears[2] == 0) osd_log::error("no clear of error in the cycle of a failed result");
    env.write_reg(REG_IRQ_STATUS, 32'hf);
    env.check_counters();
  endtask

  // column 9 of weight heavy, every other column of weight 2
  function osd_table weight_table(int heavy);
    osd_table t = new();
    int e = 0;
    t.n = 24;
    t.m = 40;
    for (int j = 0; j < t.n; j++) begin
      t.ptr[j] = e;
      for (int k = 0; k < (j == 9 ? heavy : 2); k++) t.chk[e++] = (j + 3 * k) % t.m;
    end
    t.ptr[t.n] = e;
    t.e = e;
    return t;
  endfunction

  task automatic send_beats(bit [63:0] beats[$]);
    env.send(env.make_job(beats));
    env.drain();
  endtask

  // a job after every rejection cause, short packets ending on each syndrome beat
  task automatic rejections();
    osd_table t = osd_gen::random_table(70, 200, 6, 1);
    int codes[] = '{ERR_NOT_COMMITTED, ERR_SETTINGS, ERR_SHORT, ERR_LONG, ERR_N_RANGE, ERR_M_RANGE, ERR_E_RANGE,
                    ERR_POINTER_ORDER, ERR_POINTER_END, ERR_WEIGHT, ERR_CHECK_RANGE, ERR_CHECK_REPEAT};
    bit [63:0] beats[$];
    env.set_settings(127, C_MAX, 8);

    // table written, not committed
    env.load_table(t);
    job_now(t);
    env.drain();

    // dimensions
    env.commit(0, t.m, t.e);
    job_now(t);
    env.drain();
    env.commit(t.n, 0, t.e);
    job_now(t);
    env.drain();
    env.commit(t.n, M_MAX + 1, t.e);
    job_now(t);
    env.drain();
    env.commit(t.n, t.m, E_MAX + 1);
    job_now(t);
    env.drain();

    // column faults on copies of t
    for (int fault = 0; fault < 4; fault++) begin
      osd_table bad = t.copy();
      int j;
      do j = osd_knobs::pick(1, t.n - 2); while (t.weight(j) < 2);
      case (fault)
        0: bad.ptr[j+1] = bad.ptr[j] - 1;
        1: bad.ptr[j+1] = t.e + 1;
        2: bad.chk[bad.ptr[j]] = osd_knobs::pick(t.m, 16'hFFFF);
        default: bad.chk[bad.ptr[j] + 1] = bad.chk[bad.ptr[j]];
      endcase
      env.load_and_commit(bad);
      job_now(t);
      env.drain();
    end

    // weight at the limit, then one above
    for (int heavy = WEIGHT_MAX; heavy <= WEIGHT_MAX + 1; heavy++) begin
      osd_table w = weight_table(heavy);
      env.load_and_commit(w);
      job_now(w);
      env.drain();
    end

    // settings beyond the build
    env.load_and_commit(t);
    osd_gen::random_job(t, 1, beats);
    env.set_settings(127, 0, 8);
    send_beats(beats);
    env.set_settings(127, C_MAX + 1, 8);
    send_beats(beats);
    env.set_settings(127, C_MAX, LAMBDA_MAX + 1);
    send_beats(beats);
    env.set_settings(127, C_MAX, 8);

    // TLAST on every syndrome beat, on the first and the last but one soft beat, and late
    for (int cut = 1; cut <= t.syndrome_beats() + 1; cut++) send_beats(beats[0:cut-1]);
    send_beats(beats[0:beats.size()-2]);
    send_beats({beats, 64'(0)});
    send_beats({beats, beats[0:2]});
    send_beats(beats);

    osd_log::info($sformatf("rejected by code: %0d not committed, %0d settings, %0d short, %0d long, %0d %0d %0d %0d %0d %0d %0d %0d commit",
                            env.sb.code_count[ERR_NOT_COMMITTED], env.sb.code_count[ERR_SETTINGS],
                            env.sb.code_count[ERR_SHORT], env.sb.code_count[ERR_LONG], env.sb.code_count[ERR_N_RANGE],
                            env.sb.code_count[ERR_M_RANGE], env.sb.code_count[ERR_E_RANGE],
                            env.sb.code_count[ERR_POINTER_ORDER], env.sb.code_count[ERR_POINTER_END],
                            env.sb.code_count[ERR_WEIGHT], env.sb.code_count[ERR_CHECK_RANGE],
                            env.sb.code_count[ERR_CHECK_REPEAT]));
    foreach (codes[i])
      if (env.sb.code_count[codes[i]] == 0) osd_log::error($sformatf("no job rejected with code 0x%02h", codes[i]));
    env.check_counters();
  endtask

  // bursts past the top of the address space, held write responses, a table beat in a commit's
  // perform cycle, resets while the check pass runs and during the map clear
  task automatic table_corners();
    osd_table t = osd_gen::random_table(90, 100, 6, 1);
    osd_table big = full_table();
    bit [1:0] resp;
    env.knobs.gap_pct = 0;
    env.knobs.axil_delay = 0;
    env.set_settings(127, C_MAX, 8);
    env.load_and_commit(t);

    // nothing is written past the top, so the table stays committed
    for (int count = 1; count <= 6; count++) begin
      bit [63:0] data[$];
      bit [7:0] strb[$];
      for (int b = 0; b < count; b++) begin
        data.push_back({$urandom, $urandom});
        strb.push_back(8'hff);
      end
      env.axi.write(count % 2 ? 20'hFFFF8 : 20'hFFFF0, data, strb, resp);
      if (resp != 2'b10) osd_log::error($sformatf("burst of %0d beats past the top answered %b", count, resp));
    end
    jobs_on(t, 3, 1);
    env.drain();

    // write responses held back
    env.knobs.bready_delay = 6;
    env.load_and_commit(t);
    env.knobs.bready_delay = 0;

    // the same check beats again, with a commit request performed inside the burst
    for (int round = 0; round < 6 && env.sb.beats_at_commit == 0; round++) begin
      bit [63:0] data[$];
      bit [7:0] strb[$];
      for (int a = 0; a < (t.e + 3) / 4 && a < 64; a++) begin
        data.push_back({t.chk[4*a+3], t.chk[4*a+2], t.chk[4*a+1], t.chk[4*a]});
        strb.push_back(8'hff);
      end
      fork
        env.axi.write(20'h10000, data, strb, resp);
        begin
          while (env.sb.burst_beat < 2 + round) @(posedge ctl.clk);
          env.write_reg(REG_CONTROL, 32'h1);
        end
      join
      wait_pass();
    end
    if (env.sb.beats_at_commit == 0) osd_log::error("no table beat fell in the perform cycle of a commit");
    jobs_on(t, 3, 1);
    env.drain();

    // reset while the pass runs, then commit the same memory again
    env.load_table(big);
    env.write_reg(REG_TABLE_N, N_MAX);
    env.write_reg(REG_TABLE_M, M_MAX);
    env.write_reg(REG_TABLE_E, E_MAX);
    env.write_reg(REG_CONTROL, 32'h1);
    repeat (osd_knobs::pick(10, 200)) @(posedge ctl.clk);
    if (env.sb.state != TABLE_CHECKING) osd_log::error("check pass not running at the reset");
    reset(osd_knobs::pick(1, 4));

    // reset again within the map clear
    repeat (osd_knobs::pick(2, CLEAR_CYCLES - 2)) @(posedge ctl.clk);
    reset(osd_knobs::pick(1, 4));
    env.commit(N_MAX, M_MAX, E_MAX);
    jobs_on(big, 2, 1);
    env.drain();
    env.load_and_commit(t);
    jobs_on(t, 3, 1);
    env.drain();

    osd_log::info($sformatf("beats in a commit's perform cycle %0d, resets in the pass %0d and in the map clear %0d",
                            env.sb.beats_at_commit, env.sb.reset_points[5], env.sb.reset_points[4]));
    if (env.sb.reset_points[5] == 0) osd_log::error("no reset while the check pass ran");
    if (env.sb.reset_points[4] == 0) osd_log::error("no reset during the map clear");
    env.check_counters();
  endtask
endclass
