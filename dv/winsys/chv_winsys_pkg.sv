`default_nettype none

`include "chv_defs.vh"
`include "chv_win_defs.vh"

package chv_winsys_pkg;
  import chv_win_tb_pkg::*;

  typedef chv_tb_pkg::chv_code chv_code;
  typedef chv_tb_pkg::chv_env chv_env;
  typedef chv_tb_pkg::chv_job chv_job;
  typedef chv_tb_pkg::chv_expect chv_expect;
  typedef chv_tb_pkg::chv_packet chv_packet;
  typedef chv_tb_pkg::chv_model chv_model;

  localparam int LANES = chv_tb_pkg::LANES;

  function automatic void sys_error(string text);
    win_log::error(text);
  endfunction

  // case files of dv/py/win_cases.py
  class winsys_case;
    string dir;
    string label;
    chv_code table_code;
    int m, n, w, c, vars, max_iter, norm;
    bit [31:0] map[];
    int prior[];
    int checks[][$];
    int logicals[][$];
    int count, rounds;
    bit [M_ROUND_MAX-1:0] raw[][];
    bit [N_FRAME_MAX-1:0] truth[][2];
    bit reference_fail[][2];

    function new(string name, string label);
      dir = {"dv/tests/cases/", name, "/"};
      this.label = label;
    endfunction

    function string suffix();
      return LANES == 64 ? "_l64" : "_l16";
    endfunction

    function int open(string path);
      int fd = $fopen(path, "r");
      if (fd == 0) sys_error($sformatf("cannot open %s", path));
      return fd;
    endfunction

    function bit expect_word(int fd, string want, string path);
      string word;
      if ($fscanf(fd, "%s", word) != 1 || word != want) begin
        sys_error($sformatf("%s: expected '%s', found '%s'", path, want, word));
        return 0;
      end
      return 1;
    endfunction

    function bit read_table();
      string path = {dir, "table", suffix(), ".txt"};
      int fd = open(path);
      string line;
      int tn, tm, tw, edges, lanes;
      if (fd == 0) return 0;
      void'($fgets(line, fd));
      if ($fscanf(fd, "%d %d %d %d %d", tn, tm, tw, edges, lanes) != 5 || lanes != LANES) begin
        sys_error($sformatf("%s: bad header or not for %0d lanes", path, LANES));
        $fclose(fd);
        return 0;
      end
      table_code = new(tn, tm, tw);
      for (int r = 0; r < tw; r++) begin
        int layer_end, descriptors, total = 0;
        if ($fscanf(fd, "%d %d", layer_end, descriptors) != 2) begin
          sys_error($sformatf("%s: row %0d cut short", path, r));
          $fclose(fd);
          return 0;
        end
        table_code.layer_end[r] = layer_end;
        for (int d = 0; d < descriptors; d++) begin
          int check, weight;
          void'($fscanf(fd, "%d %d", check, weight));
          table_code.set_desc(r, d, check, weight);
          total += weight;
        end
        for (int j = 0; j < total; j++) begin
          int v;
          void'($fscanf(fd, "%d", v));
          table_code.set_slot(r, j, v);
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    // priors of a rate: one value for data columns, one for every other variable
    function bit read_manager();
      string path = {dir, "manager", suffix(), ".txt"};
      int fd = open(path);
      string line;
      string word;
      string rate;
      int data_prior, other_prior;
      bit found = 0;
      if (fd == 0) return 0;
      void'($fgets(line, fd));
      if ($fscanf(fd, "%d %d %d %d %d %d %d", m, n, w, c, vars, max_iter, norm) != 7) begin
        sys_error($sformatf("%s: bad settings line", path));
        $fclose(fd);
        return 0;
      end
      map = new[vars];
      prior = new[vars];
      if (!expect_word(fd, "map", path)) return 0;
      foreach (map[v]) if ($fscanf(fd, "%h", map[v]) != 1) sys_error($sformatf("%s: map cut short", path));
      while (!found && $fscanf(fd, "%s %s %d %d", word, rate, data_prior, other_prior) == 4)
        found = word == "priors" && rate == label;
      $fclose(fd);
      if (!found) begin
        sys_error($sformatf("%s: no priors of %s", path, label));
        return 0;
      end
      foreach (prior[v]) prior[v] = map[v][1:0] == KIND_DATA ? data_prior : other_prior;
      return 1;
    endfunction

    function bit read_code();
      string path = {dir, "code.txt"};
      int fd = open(path);
      string line;
      int cm, cn, k;
      if (fd == 0) return 0;
      void'($fgets(line, fd));
      if ($fscanf(fd, "%d %d %d", cm, cn, k) != 3 || cm != m || cn != n) begin
        sys_error($sformatf("%s: header does not match m %0d n %0d", path, m, n));
        $fclose(fd);
        return 0;
      end
      checks = new[m];
      logicals = new[k];
      for (int i = 0; i < m + k; i++) begin
        int weight;
        if (!expect_word(fd, i < m ? "check" : "logical", path)) return 0;
        void'($fscanf(fd, "%d", weight));
        for (int j = 0; j < weight; j++) begin
          int q;
          void'($fscanf(fd, "%d", q));
          if (i < m) checks[i].push_back(q);
          else logicals[i-m].push_back(q);
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    function bit read_words(int fd, int bits, output bit [N_FRAME_MAX-1:0] value);
      value = 0;
      for (int i = 0; i < ceil64(bits); i++) begin
        bit [63:0] word;
        if ($fscanf(fd, "%h", word) != 1) return 0;
        for (int b = 0; b < 64 && 64 * i + b < bits; b++) value[64*i+b] = word[b];
      end
      return 1;
    endfunction

    function bit read_streams();
      string path = {dir, "streams_", label, ".txt"};
      int fd = open(path);
      string line;
      int sm, sn;
      if (fd == 0) return 0;
      void'($fgets(line, fd));
      if ($fscanf(fd, "%d %d %d %d", count, rounds, sm, sn) != 4 || sm != m || sn != n) begin
        sys_error($sformatf("%s: header does not match m %0d n %0d", path, m, n));
        $fclose(fd);
        return 0;
      end
      raw = new[count];
      truth = new[count];
      reference_fail = new[count];
      for (int k = 0; k < count; k++) begin
        int index;
        int flags[4];
        bit [N_FRAME_MAX-1:0] value;
        if (!expect_word(fd, "stream", path)) return 0;
        void'($fscanf(fd, "%d", index));
        if (index != k || !expect_word(fd, "rounds", path)) return 0;
        raw[k] = new[rounds];
        for (int t = 0; t < rounds; t++) begin
          if (!read_words(fd, m, value)) sys_error($sformatf("%s: stream %0d round %0d cut short", path, k, t));
          raw[k][t] = value[M_ROUND_MAX-1:0];
        end
        for (int mode = 0; mode < 2; mode++) begin
          if (!expect_word(fd, mode == 0 ? "truth0" : "truth1", path)) return 0;
          if (!read_words(fd, n, truth[k][mode])) sys_error($sformatf("%s: stream %0d truth cut short", path, k));
        end
        if (!expect_word(fd, "ref", path)) return 0;
        if ($fscanf(fd, "%d %d %d %d", flags[0], flags[1], flags[2], flags[3]) != 4)
          sys_error($sformatf("%s: stream %0d reference figures cut short", path, k));
        // 16-lane rows first, then 64-lane rows
        for (int mode = 0; mode < 2; mode++) reference_fail[k][mode] = flags[(LANES == 64 ? 2 : 0) + mode];
      end
      $fclose(fd);
      return 1;
    endfunction

    function bit load();
      return read_table() && read_manager() && read_code() && read_streams() && table_code.n == vars &&
          table_code.m == w * m;
    endfunction

    // a frame that differs from the truth by a residual with a syndrome or odd overlap with a Z logical
    function bit logical_failure(bit [N_FRAME_MAX-1:0] frame, int stream, int mode);
      bit [N_FRAME_MAX-1:0] residual = frame ^ truth[stream][mode];
      foreach (checks[i]) begin
        bit parity = 0;
        for (int j = 0; j < checks[i].size(); j++) parity ^= residual[checks[i][j]];
        if (parity) return 1;
      end
      foreach (logicals[i]) begin
        bit parity = 0;
        for (int j = 0; j < logicals[i].size(); j++) parity ^= residual[logicals[i][j]];
        if (parity) return 1;
      end
      return 0;
    endfunction
  endclass

  // jobs the manager submits to the decoder, given to the decoder testbench's scoreboard
  class winsys_jobs;
    virtual win_dec_if dec;
    virtual chv_ctl_if dctl;
    virtual win_stream_if synd;
    virtual winsys_sel_if sel;
    chv_env env;
    chv_job settings;

    bit aw_seen, w_seen;
    bit [31:0] aw_addr, w_data;
    int unsigned aw_cycle, w_cycle;
    bit [63:0] beats[$];
    bit [7:0] packet_tag;
    int submits;
    int aborts;
    int packets;
    int strays;

    function new(virtual win_dec_if dec, virtual chv_ctl_if dctl, virtual win_stream_if synd,
                 virtual winsys_sel_if sel, chv_env env);
      this.dec = dec;
      this.dctl = dctl;
      this.synd = synd;
      this.sel = sel;
      this.env = env;
    endfunction

    function void written(bit [31:0] addr, bit [31:0] data, int unsigned performed);
      case (addr[11:0])
        `CHV_REG_JOB_SUBMIT: submitted(data[7:0], performed);
        `CHV_REG_ABORT: aborted(data[7:0], performed);
        default: sys_error($sformatf("manager wrote decoder register %03h", addr[11:0]));
      endcase
    endfunction

    function void submitted(bit [7:0] tag, int unsigned performed);
      chv_job job = new();
      chv_expect exp = new();
      job.tag = tag;
      job.max_iter = settings.max_iter;
      job.trial_iter = settings.trial_iter;
      job.depth = settings.depth;
      job.k = settings.k;
      job.budget = settings.budget;
      job.window = settings.window;
      job.norm = settings.norm;
      job.prior_buffer = 0;
      job.seed = settings.seed;
      exp.index = env.submitted++;
      exp.job = job;
      exp.code = env.code;
      exp.model = env.model;
      exp.submit_cycle = performed;
      exp.submit_stalls = dctl.stalls;
      exp.check_bound = 1;
      exp.abort_after = 0;
      exp.abort_cycle = 0;
      if (env.commit_error != chv_tb_pkg::ERR_NONE) exp.fixed = chv_model::rejected(tag, env.commit_error);
      else env.priors_of(0, env.code.n, exp.prior);
      env.expected.push_back(exp);
      env.outstanding++;
      env.buffer_users[0]++;
      submits++;
    endfunction

    // the abort of a timed-out job ends it at the sweep that its header reports
    function void aborted(bit [7:0] tag, int unsigned performed);
      aborts++;
      foreach (env.expected[i])
        if (env.expected[i].job.tag == tag) begin
          env.expected[i].abort_after = -1;
          env.expected[i].abort_cycle = performed;
          env.expected[i].check_bound = 0;
          return;
        end
    endfunction

    function void packet_done(int unsigned cycle);
      bit s[];
      chv_packet packet;
      chv_expect exp;
      packets++;
      foreach (env.expected[i])
        if (env.expected[i].job.tag == packet_tag && env.expected[i].synd.size() == 0 && env.expected[i].fixed == null) begin
          exp = env.expected[i];
          break;
        end
      if (exp == null) begin
        strays++;
        return;
      end
      s = new[exp.code.m];
      foreach (s[j]) s[j] = beats[j/64][j%64];
      packet = new(packet_tag, s, exp.code.m);
      packet.started = 1;
      packet.finished = 1;
      packet.last_cycle = cycle;
      packet.last_stalls = dctl.stalls;
      exp.synd = s;
      exp.packet = packet;
    endfunction

    task automatic run();
      forever begin
        @(posedge dec.clk);
        if (!dctl.rst_n) begin
          aw_seen = 0;
          w_seen = 0;
          beats.delete();
          continue;
        end
        if (!sel.host_owns) begin
          if (dec.awvalid && dec.awready) begin
            aw_seen = 1;
            aw_addr = dec.awaddr;
            aw_cycle = dctl.cycle;
          end
          if (dec.wvalid && dec.wready) begin
            w_seen = 1;
            w_data = dec.wdata;
            w_cycle = dctl.cycle;
          end
          if (aw_seen && w_seen) begin
            written(aw_addr, w_data, aw_cycle > w_cycle ? aw_cycle : w_cycle);
            aw_seen = 0;
            w_seen = 0;
          end
        end
        if (synd.tvalid && synd.tready) begin
          if (beats.size() == 0) packet_tag = synd.tuser[7:0];
          beats.push_back(synd.tdata);
          if (synd.tlast) begin
            packet_done(dctl.cycle);
            beats.delete();
          end
        end
      end
    endtask
  endclass

  class winsys_bench;
    virtual win_ctl_if wctl;
    virtual chv_ctl_if dctl;
    virtual winsys_sel_if sel;
    win_knobs knobs;
    win_axil_master axil;
    win_round_source source;
    win_sink commit_sink;
    win_scoreboard sb;
    chv_env env;
    winsys_jobs jobs;
    winsys_case item;

    int streams_run;
    int failures;
    int exact;
    int reference_failures;
    int windows_before;

    function new(virtual win_ctl_if wctl, virtual win_axil_if axil_vif, virtual win_dec_if dec_vif,
                 virtual win_stream_if round_vif, virtual win_stream_if synd_vif, virtual win_stream_if res_vif,
                 virtual win_stream_if commit_vif, virtual chv_ctl_if dctl,
                 virtual chv_axil_if daxil, virtual chv_axi_if daxi,
                 virtual chv_synd_if dsynd, virtual chv_result_if dres,
                 virtual winsys_sel_if sel);
      this.wctl = wctl;
      this.dctl = dctl;
      this.sel = sel;
      knobs = new();
      knobs.beat_gap_pct = 0;
      knobs.commit_ready_pct = 90;
      axil = new(axil_vif, wctl, knobs);
      source = new(round_vif, wctl, knobs);
      commit_sink = new(commit_vif, knobs);
      sb = new(wctl, axil_vif, dec_vif, round_vif, synd_vif, res_vif, commit_vif);
      env = new(dctl, daxil, daxi, dsynd, dres);
      jobs = new(dec_vif, dctl, synd_vif, sel, env);
    endfunction

    function void idle();
      axil.idle();
      source.idle();
      env.axil.idle();
      env.axi.idle();
    endfunction

    task automatic start();
      fork
        source.run();
        commit_sink.run();
        env.monitor();
        jobs.run();
        forever begin
          @(posedge wctl.clk);
          sb.sample();
        end
      join_none
    endtask

    task automatic write_reg(bit [14:0] addr, bit [31:0] data, int delay = -1);
      bit [1:0] resp;
      axil.write(addr, data, resp, delay);
    endtask

    task automatic read_reg(bit [14:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      axil.read(addr, data, resp);
    endtask

    // decoder table, priors and job registers through the host's own port
    task automatic load_decoder(bit search);
      chv_job job = new();
      chv_code table_code = item.table_code;
      sel.host_owns = 1;
      env.load_table(table_code);
      env.commit(table_code);
      env.load_priors(0, item.prior);
      job.max_iter = item.max_iter;
      job.norm = item.norm;
      job.window = 8;
      job.seed = 16'h5eed;
      if (search) begin
        job.depth = 2;
        job.k = 8;
        job.budget = 8;
        job.trial_iter = 4;
      end else begin
        job.depth = 0;
        job.k = 0;
        job.budget = 0;
        job.trial_iter = 1;
      end
      jobs.settings = job;
      env.reg_write(`CHV_REG_JOB_ITER, {16'd0, job.trial_iter[7:0], job.max_iter[7:0]});
      env.reg_write(`CHV_REG_JOB_SEARCH, {12'd0, job.window[3:0], 3'd0, job.k[4:0], 5'd0, job.depth[2:0]});
      env.reg_write(`CHV_REG_JOB_BUDGET, {16'd0, job.budget[15:0]});
      env.reg_write(`CHV_REG_JOB_MISC, {23'd0, 1'b0, 6'd0, job.norm[1:0]});
      env.reg_write(`CHV_REG_JOB_SEED, {16'd0, job.seed});
      @(posedge wctl.clk);
      sel.host_owns = 0;
    endtask

    // result wait limit: twice the decoder's cycle bound of one job, in units of 256 cycles
    function int result_timeout();
      chv_job job = jobs.settings;
      longint bound = longint'(job.max_iter + job.budget * job.trial_iter) * env.code.ic() + env.code.rc(job.budget);
      return int'((2 * bound + ceil64(item.w * item.m) + 255) / 256) + 4;
    endfunction

    task automatic configure(bit ref_mode);
      write_reg(REG_CFG_M, item.m);
      write_reg(REG_CFG_N, item.n);
      write_reg(REG_CFG_WINDOW, {19'd0, 5'(item.c), 3'd0, 5'(item.w)});
      write_reg(REG_CFG_VARS, item.vars);
      write_reg(REG_CFG_MODE, ref_mode);
      write_reg(REG_DEC_BASE, 0);
      write_reg(REG_RESULT_TIMEOUT, result_timeout());
      for (int v = 0; v < item.vars; v++) write_reg(MAP_BASE + 15'(4 * v), item.map[v], 0);
    endtask

    // one stream at the readout's pace: a round every period cycles, its beats back to back
    task automatic run_stream(int stream, bit ref_mode, int period);
      bit [N_FRAME_MAX-1:0] frame;
      bit fail;
      int waited = 0;
      int limit;
      write_reg(REG_START, 1);
      repeat ((VARS_MAX + 1) / 2 + 12) @(posedge wctl.clk);
      for (int t = 0; t < item.rounds; t++) begin
        win_round round = new();
        for (int b = 0; b < ceil64(item.m); b++) round.beats.push_back(item.raw[stream][t][64*b+:64]);
        round.last = t == item.rounds - 1;
        round.gap = t == 0 ? 0 : period - ceil64(item.m);
        source.add(round);
      end
      limit = item.rounds * (period + 256 * result_timeout()) + 100000;
      while (waited < limit && !(source.sent >= source.queued && sb.settled())) begin
        @(posedge wctl.clk);
        waited++;
      end
      if (waited >= limit) begin
        sys_error($sformatf("stream %0d did not end: state %0d phase %0d, %0d of %0d rounds sent", stream,
                            sb.model.state, sb.model.phase, source.sent, source.queued));
        return;
      end
      repeat (8) @(posedge wctl.clk);

      frame = 0;
      for (int word = 0; word < (item.n + 31) / 32; word++) begin
        bit [31:0] value;
        read_reg(FRAME_BASE + 15'(4 * word), value);
        frame[32*word+:32] = value;
      end
      if (frame != sb.model.frame) sys_error($sformatf("stream %0d: frame read differs from the model's frame", stream));
      fail = item.logical_failure(frame, stream, ref_mode);
      failures += fail;
      exact += frame == item.truth[stream][ref_mode];
      reference_failures += item.reference_fail[stream][ref_mode];
      streams_run++;
      win_log::info($sformatf("stream %0d: %0d windows, final frame %s (Python reference %s)", stream,
                              sb.model.windows_done - windows_before, fail ? "fails" : "holds",
                              item.reference_fail[stream][ref_mode] ? "fails" : "holds"));
      windows_before = sb.model.windows_done;
    endtask

    task automatic run(string name, string label, int first, int count, bit ref_mode, bit search, int period);
      item = new(name, label);
      if (!item.load()) begin
        sys_error($sformatf("case %s %s could not be read", name, label));
        return;
      end
      if (first + count > item.count) begin
        sys_error($sformatf("case %s %s holds %0d streams, %0d asked from %0d", name, label, item.count, count, first));
        return;
      end
      win_log::info($sformatf("case %s %s: m %0d n %0d W %0d C %0d N %0d, %0d rounds, reference mode %0d, search %0d",
                              name, label, item.m, item.n, item.w, item.c, item.vars, item.rounds, ref_mode, search));
      load_decoder(search);
      if (env.code == null) return;
      configure(ref_mode);
      for (int k = first; k < first + count; k++) run_stream(k, ref_mode, period);
    endtask

    function void report();
      win_log::info($sformatf("logical error rate of the final frame: %0d of %0d streams (%0.3f); Python reference, sliding window with the NumPy min-sum on the same streams: %0d of %0d (%0.3f)",
                              failures, streams_run, streams_run ? real'(failures) / streams_run : 0.0,
                              reference_failures, streams_run,
                              streams_run ? real'(reference_failures) / streams_run : 0.0));
      win_log::info($sformatf("%0d of %0d final frames equal the true cumulative data error", exact, streams_run));
      if (failures != reference_failures)
        win_log::info($sformatf("the measured rate differs from the reference by %0d streams", failures - reference_failures));
      win_log::info($sformatf("decoder side: %0d submits, %0d aborts, %0d syndrome packets (%0d stray), %0d results checked against the decoder model, worst cycle-bound use %0.3f",
                              jobs.submits, jobs.aborts, jobs.packets, jobs.strays, env.results, env.worst_bound));
      win_log::info($sformatf("manager side: %0d windows (causes %0d %0d %0d %0d %0d %0d), %0d syndrome and %0d commit packets checked, %0d windows in the cycle bound, least slack %0d",
                              sb.model.windows_done, sb.model.causes[0], sb.model.causes[1], sb.model.causes[2],
                              sb.model.causes[3], sb.model.causes[4], sb.model.causes[5], sb.synd_packets,
                              sb.commit_packets, sb.bound_checked, sb.least_slack));
    endfunction
  endclass

endpackage

`default_nettype wire
