class chv_expect;
  int index;
  chv_job job;
  chv_code code;
  chv_model model;
  int prior[];
  bit synd[];
  chv_result fixed;
  chv_packet packet;
  int unsigned submit_cycle;
  int unsigned submit_stalls;
  int abort_after;
  int unsigned abort_cycle;
  bit check_bound;
  bit stalled;
  bit abort_in_pass;
endclass

class chv_coverage;
  int hits[string];

  covergroup cg_job with function sample(int status, int err, int iterations, int norm, bit stalled);
    cp_status: coverpoint status {
      bins success = {0};
      bins invalid = {1};
      bins aborted = {2};
      bins rejected = {3};
    }
    cp_err: coverpoint err {
      bins none = {0};
      bins not_committed = {1};
      bins settings = {2};
      bins length = {3};
      bins missing = {4};
      bins timeout = {5};
      bins table_fault = {[16:25]};
    }
    cp_iterations: coverpoint iterations {
      bins zero = {0};
      bins one = {1};
      bins few = {[2:3]};
      bins some = {[4:7]};
      bins many = {[8:15]};
      bins lots = {[16:255]};
    }
    cp_norm: coverpoint norm {
      bins code[] = {[0:3]};
    }
    cp_stalled: coverpoint stalled {
      bins free = {0};
      bins stalled = {1};
    }
    status_x_err: cross cp_status, cp_err;
    stalled_x_status: cross cp_stalled, cp_status;
  endgroup

  covergroup cg_packet with function sample(int outcome, int beats);
    cp_outcome: coverpoint outcome {
      bins paired = {0};
      bins drained = {1};
      bins missing = {2};
      bins length = {3};
    }
    cp_beats: coverpoint beats {
      bins one = {1};
      bins two = {2};
      bins more = {[3:64]};
    }
    outcome_x_beats: cross cp_outcome, cp_beats;
  endgroup

  covergroup cg_commit with function sample(int err);
    cp_err: coverpoint err {
      bins ok = {0};
      bins fault[] = {[16:25]};
    }
  endgroup

  function new();
    cg_job = new();
    cg_packet = new();
    cg_commit = new();
  endfunction

  function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function void job(chv_result res, int norm, bit stalled);
    cg_job.sample(res.status, res.err, res.iterations, norm, stalled);
    hit($sformatf("status %0d error %02h", res.status, res.err));
    if (res.status != ST_REJECTED) hit($sformatf("norm %0d", norm));
    if (stalled && res.has_corr) hit("backpressure during correction");
    if (res.trials > 0) hit(res.status == ST_SUCCESS ? "search found a correction" : "search ran without success");
  endfunction

  function void packet(int outcome, int beats);
    string names[4] = '{"paired", "drained", "missing", "length"};
    cg_packet.sample(outcome, beats);
    hit($sformatf("syndrome packet %s", names[outcome]));
  endfunction

  function void commit(int err);
    cg_commit.sample(err);
    hit($sformatf("commit error %02h", err));
  endfunction

  function void report();
    foreach (hits[name]) $display("cover %s: %0d", name, hits[name]);
  endfunction
endclass

class chv_env;
  virtual chv_ctl_if ctl;
  virtual chv_result_if rvif;
  chv_knobs knobs;
  chv_axil_master axil;
  chv_axi_master axi;
  chv_synd_source source;
  chv_result_sink sink;
  chv_coverage cov;

  chv_code code;
  chv_model model;
  byte unsigned shadow[2][];
  int buffer_users[2];
  byte commit_error;

  chv_expect expected[$];
  int submitted;
  int outstanding;
  int results;
  int unsigned last_result_cycle;
  int unsigned last_result_stalls;
  int bound_misses;
  real worst_bound;
  longint model_sweeps;
  longint model_slots;
  int model_parity_passes;
  int model_failed;
  bit [63:0] beats[$];
  bit [7:0] beat_tags[$];
  bit stalled_now;
  int unsigned first_beat_cycle;
  int results_fd;
  int bestu_checked;
  chv_result last_got;
  chv_result last_want;

  function new(virtual chv_ctl_if ctl, virtual chv_axil_if lvif, virtual chv_axi_if avif,
               virtual chv_synd_if svif, virtual chv_result_if rvif);
    this.ctl = ctl;
    this.rvif = rvif;
    knobs = new();
    knobs.quiet();
    axil = new(lvif, ctl, knobs);
    axi = new(avif, knobs);
    source = new(svif, ctl, knobs);
    sink = new(rvif, knobs);
    cov = new();
    for (int b = 0; b < 2; b++) begin
      shadow[b] = new[N_MAX];
      for (int v = 0; v < N_MAX; v++) shadow[b][v] = 0;
    end
    commit_error = ERR_NOT_COMMITTED;
    results_fd = 0;
    worst_bound = 0.0;
  endfunction

  function void idle();
    axil.idle();
    axi.idle();
    source.idle();
  endfunction

  // state a reset clears
  function void forget();
    expected.delete();
    source.queue.delete();
    source.flush = 1;
    axil.lock = new(1);
    axi.lock = new(1);
    beats.delete();
    beat_tags.delete();
    outstanding = 0;
    buffer_users[0] = 0;
    buffer_users[1] = 0;
    code = null;
    model = null;
    commit_error = ERR_NOT_COMMITTED;
    last_result_cycle = ctl.cycle;
    last_result_stalls = ctl.stalls;
  endfunction

  // registers
  task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit [1:0] want = 2'b00);
    bit [1:0] resp;
    int unsigned performed;
    axil.write(addr, data, resp, performed);
    if (resp != want) chv_log::error($sformatf("register write %03h: response %0d, expected %0d", addr, resp, want));
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data, input bit [1:0] want = 2'b00);
    bit [1:0] resp;
    axil.read(addr, data, resp);
    if (resp != want) chv_log::error($sformatf("register read %03h: response %0d, expected %0d", addr, resp, want));
  endtask

  task automatic expect_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] data;
    reg_read(addr, data);
    if ((data & mask) != value)
      chv_log::error($sformatf("%s: register %03h reads %08h, expected %08h under mask %08h", what, addr, data, value, mask));
  endtask

  // edge table, one burst per row or smaller pieces
  task automatic load_table(chv_code table_code, bit [1:0] want = 2'b00);
    for (int r = 0; r < table_code.w; r++) begin
      int beat = 0;
      while (beat < chv_code::row_beats()) begin
        bit [63:0] data[$];
        bit [7:0] strb[$];
        bit [1:0] resp;
        int length = chv_code_gen::pick(0, 3) == 0 ? chv_code_gen::pick(1, chv_code::row_beats() - beat)
                                                  : chv_code::row_beats() - beat;
        int unsigned addr = chv_code::row_addr(r) + 8 * beat;
        if (length == 1 && chv_code_gen::pick(0, 1)) begin
          // the same beat in two halves with complementary strobes
          bit [7:0] mask = chv_code_gen::pick(1, 254);
          data.push_back(table_code.row_beat(r, beat));
          strb.push_back(mask);
          axi.write(addr, data, strb, resp);
          if (resp != want) chv_log::error($sformatf("table write row %0d beat %0d: response %0d", r, beat, resp));
          strb[0] = ~mask;
        end else begin
          for (int i = 0; i < length; i++) begin
            data.push_back(table_code.row_beat(r, beat + i));
            strb.push_back(8'hff);
          end
        end
        axi.write(addr, data, strb, resp);
        if (resp != want) chv_log::error($sformatf("table write row %0d beat %0d: response %0d", r, beat, resp));
        beat += length;
      end
    end
  endtask

  // priors as written bytes, with junk in bits 7:6 and -32 for some -31
  task automatic load_priors(int buffer, int prior[]);
    int n = prior.size();
    int total = (n + 7) / 8;
    wait (buffer_users[buffer] == 0);
    for (int v = 0; v < n; v++) begin
      byte unsigned raw = prior[v][5:0];
      if (prior[v] == -31 && chv_code_gen::pick(0, 1)) raw = 8'h20;
      raw[7:6] = chv_code_gen::pick(0, 3);
      shadow[buffer][v] = raw;
    end
    for (int start = 0; start < total; start += 32) begin
      bit [63:0] data[$];
      bit [7:0] strb[$];
      bit [1:0] resp;
      for (int b = start; b < total && b < start + 32; b++) begin
        bit [63:0] word = 0;
        for (int i = 0; i < 8; i++) if (8 * b + i < n) word[8*i+:8] = shadow[buffer][8*b+i];
        data.push_back(word);
        strb.push_back(8'hff);
      end
      axi.write(`CHV_AXI_PRIOR0_BASE + buffer * 20'h10000 + 8 * start, data, strb, resp);
      if (resp != 2'b00) chv_log::error($sformatf("prior write buffer %0d beat %0d: response %0d", buffer, start, resp));
    end
  endtask

  function void priors_of(int buffer, int n, output int prior[]);
    prior = new[n];
    for (int v = 0; v < n; v++) prior[v] = chv_model::prior_value(shadow[buffer][v]);
  endfunction

  // commit and compare the check pass with the model
  task automatic commit(chv_code table_code, int reg_n = -1);
    byte fault;
    int row;
    int index;
    bit [31:0] status;
    int polls = 0;
    table_code.check_pass(fault, row, index);
    if (reg_n >= 0) fault = ERR_DIMS;
    reg_write(`CHV_REG_CODE_N, reg_n >= 0 ? reg_n : table_code.n);
    reg_write(`CHV_REG_CODE_M, table_code.m);
    reg_write(`CHV_REG_CODE_COMMIT, table_code.w);
    do begin
      reg_read(`CHV_REG_CODE_STATUS, status);
      polls++;
    end while ((status[1:0] == 2'd1 || status[1:0] == 2'd0) && polls < 2000);
    if (fault == ERR_NONE) begin
      if (status[1:0] != 2'd2 || status[23:16] != 0)
        chv_log::error($sformatf("commit of a clean table: CODE_STATUS %08h", status));
      table_code.prepare();
      code = table_code;
      model = new(code);
      commit_error = ERR_NONE;
    end else begin
      bit [31:0] location;
      if (status[1:0] != 2'd3 || status[23:16] != fault)
        chv_log::error($sformatf("commit fault %02h: CODE_STATUS %08h", fault, status));
      reg_read(`CHV_REG_CODE_ERR_LOC, location);
      if (location[9:0] != row || location[23:16] != index)
        chv_log::error($sformatf("commit fault %02h: CODE_ERR_LOC %08h, expected row %0d index %0d",
                                 fault, location, row, index));
      code = null;
      model = null;
      commit_error = fault;
    end
    cov.commit(fault);
  endtask

  // submit with the job's own settings, exp stays null after a refused submit
  task automatic submit(chv_job job, output chv_expect exp, input bit expect_refusal = 0);
    int unsigned performed;
    bit [1:0] resp;
    if (!expect_refusal) wait (outstanding < JOBQ_DEPTH);
    reg_write(`CHV_REG_JOB_ITER, {16'd0, job.trial_iter[7:0], job.max_iter[7:0]});
    reg_write(`CHV_REG_JOB_SEARCH, {12'd0, job.window[3:0], 3'd0, job.k[4:0], 5'd0, job.depth[2:0]});
    reg_write(`CHV_REG_JOB_BUDGET, {16'd0, job.budget[15:0]});
    reg_write(`CHV_REG_JOB_MISC, {23'd0, job.prior_buffer, 6'd0, job.norm[1:0]});
    reg_write(`CHV_REG_JOB_SEED, {16'd0, job.seed});
    axil.write(`CHV_REG_JOB_SUBMIT, {24'd0, job.tag}, resp, performed);
    if (resp != 2'b00) chv_log::error("submit write response");
    exp = null;
    if (expect_refusal) return;
    exp = new();
    exp.index = submitted++;
    exp.job = job;
    exp.code = code;
    exp.model = model;
    exp.submit_cycle = performed;
    exp.submit_stalls = ctl.stalls;
    exp.check_bound = 1;
    exp.abort_after = 0;
    exp.abort_cycle = 0;
    if (commit_error != ERR_NONE) exp.fixed = chv_model::rejected(job.tag, commit_error);
    else if (!job.settings_ok()) exp.fixed = chv_model::rejected(job.tag, ERR_SETTINGS);
    else priors_of(job.prior_buffer, code.n, exp.prior);
    expected.push_back(exp);
    outstanding++;
    buffer_users[job.prior_buffer]++;
  endtask

  function void attach_syndrome(chv_expect exp, bit s[], chv_packet packet);
    exp.synd = s;
    exp.packet = packet;
    source.queue.push_back(packet);
  endfunction

  task automatic send_syndrome(chv_expect exp, bit s[]);
    chv_packet packet = new(exp.job.tag, s, code.m);
    attach_syndrome(exp, s, packet);
    cov.packet(0, packet.words.size());
  endtask

  task automatic drain(int limit_cycles = 200000);
    int unsigned start = ctl.cycle;
    int seen = results;
    while (expected.size() > 0 && ctl.cycle - start < limit_cycles) begin
      @(posedge ctl.clk);
      if (results != seen) begin
        seen = results;
        start = ctl.cycle;
      end
    end
    if (expected.size() > 0) begin
      chv_expect oldest = expected[0];
      string packet_state = "no syndrome packet";
      if (oldest.packet != null)
        packet_state = oldest.packet.finished ? "its packet was sent" :
                       oldest.packet.started ? "its packet was cut short" : "its packet was never accepted";
      chv_log::error($sformatf("%0d results missing, none for %0d cycles, oldest tag %0d, %s", expected.size(),
                               limit_cycles, oldest.job.tag, packet_state));
    end
  endtask

  // m_axis monitor
  task automatic monitor();
    forever begin
      @(posedge ctl.clk);
      if (!ctl.rst_n) begin
        beats.delete();
        beat_tags.delete();
        stalled_now = 0;
        continue;
      end
      if (rvif.tvalid && !rvif.tready && beats.size() >= 2) stalled_now = 1;
      if (rvif.tvalid && rvif.tready) begin
        if (beats.size() == 0) first_beat_cycle = ctl.cycle;
        beats.push_back(rvif.tdata);
        beat_tags.push_back(rvif.tuser);
        if (rvif.tlast) begin
          finish_packet();
          beats.delete();
          beat_tags.delete();
          stalled_now = 0;
        end
      end
    end
  endtask

  function chv_result parse();
    chv_result got = new();
    got.tag = beats[0][7:0];
    got.status = beats[0][11:8];
    got.has_corr = beats[0][12];
    got.err = beats[0][23:16];
    got.iterations = beats[0][31:24];
    got.trials = beats[0][47:32];
    got.best_u = beats[0][63:48];
    if (beats.size() > 1) got.sweeps = beats[1][23:0];
    got.corr = new[beats.size() > 2 ? beats.size() - 2 : 0];
    foreach (got.corr[i]) got.corr[i] = beats[i+2];
    return got;
  endfunction

  function void finish_packet();
    chv_result got = parse();
    chv_result want;
    chv_expect exp;
    string lines[$];
    int corr_beats;

    results++;
    if (beats.size() < 2) begin
      chv_log::error($sformatf("result packet of %0d beats", beats.size()));
      return;
    end
    foreach (beat_tags[i])
      if (beat_tags[i] != got.tag) chv_log::error($sformatf("result beat %0d TUSER %0d, header tag %0d", i, beat_tags[i], got.tag));
    if (beats[1][63:24] != 0) chv_log::error("result beat 1 bits 63:24 not zero");
    if (expected.size() == 0) begin
      chv_log::error($sformatf("unexpected result packet: %s", got.describe()));
      return;
    end

    exp = expected.pop_front();
    outstanding--;
    buffer_users[exp.job.prior_buffer]--;
    if (exp.fixed != null) want = exp.fixed;
    else begin
      // an abort during decoding ends the job at the sweep its header reports
      if (exp.abort_after < 0) exp.abort_after = got.status == ST_ABORTED ? got.sweeps : 0;
      if (exp.abort_after == 0 && got.status == ST_ABORTED && got.sweeps == 0)
        want = chv_model::aborted_early(exp.job.tag);
      else begin
        chv_model::trace = $test$plusargs("SEARCH_TRACE");
        want = exp.model.decode(exp.job, exp.prior, exp.synd, exp.abort_after);
        chv_model::trace = 0;
        // the header cannot tell an abort before a phase's pass from one during it
        if (exp.abort_after > 0 && want.abort_phase_end) begin
          chv_result in_pass = exp.model.decode(exp.job, exp.prior, exp.synd, exp.abort_after, 1);
          string probe[$];
          if (got.compare(want, probe) != 0 && got.compare(in_pass, probe) == 0) begin
            want = in_pass;
            exp.abort_in_pass = 1;
          end
        end
      end
      model_sweeps += want.sweeps;
      model_slots += longint'(want.sweeps) * exp.code.edges;
      model_parity_passes += want.parity_pass;
      model_failed += want.status != ST_SUCCESS;
    end
    chv_restore_check::check(exp.code, exp.prior, want, got.tag, $sformatf("job %0d tag %0d", exp.index, got.tag));

    corr_beats = got.has_corr && exp.code != null ? (exp.code.n + 63) / 64 : 0;
    if (beats.size() != 2 + corr_beats)
      chv_log::error($sformatf("job %0d tag %0d: packet of %0d beats, expected %0d", exp.index, got.tag,
                               beats.size(), 2 + corr_beats));
    else if (got.compare(want, lines) != 0)
      foreach (lines[i]) chv_log::error($sformatf("job %0d (%s): %s", exp.index, exp.job.describe(), lines[i]));

    // success and best U are checked against the table itself
    if (got.has_corr && exp.code != null && got.corr.size() == (exp.code.n + 63) / 64) begin
      bit e[];
      bit out[];
      int weight = 0;
      e = new[exp.code.n];
      foreach (e[v]) e[v] = got.corr_bit(v);
      if (exp.synd.size() != exp.code.m) begin
        chv_log::error($sformatf("job %0d tag %0d: no syndrome to check the correction against", exp.index, got.tag));
      end else begin
        exp.code.parity(e, exp.synd, out);
        foreach (out[c]) weight += out[c];
        if (got.status == ST_SUCCESS && weight != 0)
          chv_log::error($sformatf("job %0d tag %0d: success but H e differs from the syndrome", exp.index, got.tag));
        if (got.best_u != weight)
          chv_log::error($sformatf("job %0d tag %0d: best U %0d, the correction leaves %0d checks unsatisfied",
                                   exp.index, got.tag, got.best_u, weight));
        bestu_checked++;
      end
    end
    if (got.has_corr && exp.code != null && got.corr.size() > 0 && exp.code.n % 64 != 0)
      if (got.corr[got.corr.size() - 1] >> (exp.code.n % 64) != 0)
        chv_log::error($sformatf("job %0d tag %0d: correction bits at or above N are set", exp.index, got.tag));

    last_got = got;
    last_want = want;
    if (exp.check_bound) check_bound(exp, want.trials);
    if (exp.abort_cycle != 0 && exp.code != null && first_beat_cycle > exp.abort_cycle &&
        first_beat_cycle - exp.abort_cycle > 2 * exp.code.ic())
      chv_log::error($sformatf("job %0d tag %0d: aborted header %0d cycles after the abort write, limit %0d",
                               exp.index, got.tag, first_beat_cycle - exp.abort_cycle, 2 * exp.code.ic()));
    cov.job(got, exp.job.norm, stalled_now);
    if (want.deepest > 0) cov.hit($sformatf("search pushed level %0d", want.deepest));
    if (got.status == ST_ABORTED && got.trials > 0) cov.hit("aborted in a trial");
    if (results_fd != 0 && exp.fixed == null)
      write_result(exp.index, got);
    last_result_cycle = ctl.cycle;
    last_result_stalls = ctl.stalls;
  endfunction

  // trials started come from the model, not from the header
  function void check_bound(chv_expect exp, int trials);
    int unsigned start = exp.submit_cycle;
    int unsigned start_stalls = exp.submit_stalls;
    longint bound;
    longint elapsed;
    chv_code bound_code = exp.code != null ? exp.code : code;
    if (bound_code == null) return;
    if (exp.packet != null && exp.packet.finished && exp.packet.last_cycle > start) begin
      start = exp.packet.last_cycle;
      start_stalls = exp.packet.last_stalls;
    end
    if (last_result_cycle > start) begin
      start = last_result_cycle;
      start_stalls = last_result_stalls;
    end
    bound = longint'(exp.job.max_iter + exp.job.budget * exp.job.trial_iter) * bound_code.ic() +
            bound_code.rc(trials);
    elapsed = longint'(ctl.cycle - start) - longint'(ctl.stalls - start_stalls);
    if (real'(elapsed) / real'(bound) > worst_bound) worst_bound = real'(elapsed) / real'(bound);
    if (elapsed > bound) begin
      bound_misses++;
      chv_log::error($sformatf("job %0d tag %0d: %0d cycles, cycle bound %0d", exp.index, exp.job.tag, elapsed, bound));
    end
  endfunction

  function void write_result(int index, chv_result got);
    string line = $sformatf("res %0d %0d %0d", index, got.status, got.sweeps);
    foreach (got.corr[i]) line = {line, $sformatf(" %016h", got.corr[i])};
    $fdisplay(results_fd, "%s", line);
  endfunction

  task automatic start();
    fork
      source.run();
      sink.run();
      monitor();
    join_none
  endtask
endclass
