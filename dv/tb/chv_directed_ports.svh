class chv_directed_ports extends chv_directed_search;
  function new(chv_env env);
    super.new(env);
  endfunction

  task automatic plain_setup(int n = 0, int m = 0);
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    int prior[];
    if (n > 0) begin
      gen.n = n;
      gen.m = m;
    end
    new_code(gen);
    if (!pgen.randomize()) chv_log::error("prior randomize failed");
    pgen.build(env.code.n, prior);
    env.load_priors(0, prior);
    pgen.build(env.code.n, prior);
    env.load_priors(1, prior);
  endtask

  task automatic plain_submit(bit [7:0] tag, output chv_expect exp, output bit s[], input int buffer = -1);
    chv_job job = plain_job(tag);
    bit e[];
    if (buffer >= 0) job.prior_buffer = buffer;
    if (env.code != null) make_syndrome(env.code, 5, 0, e, s);
    env.submit(job, exp);
  endtask

  task automatic plain_run(bit [7:0] tag, output chv_expect exp, input int buffer = -1);
    bit s[];
    plain_submit(tag, exp, s, buffer);
    if (exp.fixed == null) env.send_syndrome(exp, s);
  endtask

  // a commit whose pass was started by hand
  task automatic accept_commit(chv_code code);
    bit [31:0] status;
    int polls = 0;
    do begin
      env.reg_read(`CHV_REG_CODE_STATUS, status);
      polls++;
    end while (status[1:0] == 2'd1 && polls < 2000);
    if (status[1:0] != 2'd2) chv_log::error($sformatf("commit: CODE_STATUS %08h", status));
    code.prepare();
    env.code = code;
    env.model = new(code);
    env.commit_error = ERR_NONE;
  endtask

  task automatic uncommitted();
    env.code = null;
    env.model = null;
    env.commit_error = ERR_NOT_COMMITTED;
  endtask

  task automatic mem_write(bit [19:0] addr, bit [63:0] data[$], bit [1:0] want, string what,
                           input bit [1:0] burst = 2'b01, input bit [2:0] size = 3'd3);
    bit [7:0] strb[$];
    bit [1:0] resp;
    foreach (data[i]) strb.push_back(8'hff);
    env.axi.write(addr, data, strb, resp, burst, size);
    if (resp != want) chv_log::error($sformatf("%s: response %0d, expected %0d", what, resp, want));
  endtask

  // one syndrome beat driven by hand while the source is idle
  task automatic synd_beat(bit [7:0] tag, bit [63:0] data, bit [15:0] count, bit last, output int unsigned taken);
    virtual chv_synd_if vif = env.source.vif;
    vif.tdata <= data;
    vif.tuser <= {count, tag};
    vif.tlast <= last;
    vif.tvalid <= 1;
    do @(posedge vif.clk); while (!vif.tready);
    taken = env.ctl.cycle;
    vif.tvalid <= 0;
    vif.tlast <= 0;
  endtask

  task automatic expect_code_state(bit [1:0] state, bit [7:0] err, string what);
    env.expect_reg(`CHV_REG_CODE_STATUS, 32'h00ff0003, {8'd0, err, 14'd0, state}, what);
  endtask

  task automatic wait_result_start(bit [7:0] tag, int done_before);
    do @(posedge env.ctl.clk);
    while (!(env.rvif.tvalid && env.rvif.tready && env.rvif.tuser == tag) && env.results <= done_before);
  endtask

  // aborts before decoding
  task automatic abort_waiting();
    chv_expect exp;
    chv_expect next;
    bit e[];
    bit s[];
    int unsigned taken;
    plain_setup(N_MAX, 150);
    env.knobs.quiet();

    // waiting for its syndrome
    plain_submit(8'h10, exp, s);
    env.reg_write(`CHV_REG_ABORT, 32'h10);
    exp.fixed = chv_model::aborted_early(8'h10);
    exp.check_bound = 0;
    env.send_syndrome(exp, s);
    plain_run(8'h11, next);
    env.drain();

    // half of its packet sent
    begin
      chv_job job = plain_job(8'h12);
      chv_packet packet;
      make_syndrome(env.code, 5, 0, e, s);
      env.submit(job, exp);
      packet = new(8'h12, s, env.code.m);
      synd_beat(8'h12, packet.words[0], 0, 0, taken);
      repeat (chv_code_gen::pick(0, 20)) @(posedge env.ctl.clk);
      env.reg_write(`CHV_REG_ABORT, 32'h12);
      exp.fixed = chv_model::aborted_early(8'h12);
      exp.check_bound = 0;
      for (int b = 1; b < packet.words.size(); b++)
        synd_beat(8'h12, packet.words[b], packet.bitcount, b == packet.words.size() - 1, taken);
      plain_run(8'h13, next);
      env.drain();
    end

    // initializing, with no job ahead
    begin
      chv_job job = plain_job(8'h14);
      chv_packet packet;
      int unsigned performed;
      bit [1:0] resp;
      make_syndrome(env.code, 5, 0, e, s);
      env.submit(job, exp);
      packet = new(8'h14, s, env.code.m);
      for (int b = 0; b < packet.words.size() - 1; b++) synd_beat(8'h14, packet.words[b], 0, 0, taken);
      fork
        synd_beat(8'h14, packet.words[packet.words.size() - 1], packet.bitcount, 1, taken);
        begin
          repeat (chv_code_gen::pick(1, 6)) @(posedge env.ctl.clk);
          env.axil.write(`CHV_REG_ABORT, 32'h14, resp, performed);
        end
      join
      chv_log::info($sformatf("abort performed %0d cycles after the last syndrome beat", int'(performed - taken)));
      exp.fixed = chv_model::aborted_early(8'h14);
      exp.check_bound = 0;
      plain_run(8'h15, next);
      env.drain();
    end
  endtask

  // an abort naming a job that has just finished
  task automatic abort_race();
    plain_setup();
    for (int i = 0; i < scale(8); i++) begin
      chv_expect first;
      chv_expect next;
      chv_job job;
      bit e[];
      bit s[];
      int unsigned performed;
      bit [1:0] resp;
      int wait_beats = chv_code_gen::pick(0, 3);
      bit same_tag = i % 2;
      int done_before = env.results;
      plain_run(8'h20 + 2 * i, first);
      if (!same_tag) begin
        job = plain_job(8'h21 + 2 * i);
        env.submit(job, next);
      end
      wait_result_start(first.job.tag, done_before);
      repeat (wait_beats) @(posedge env.ctl.clk);
      env.axil.write(`CHV_REG_ABORT, {24'd0, first.job.tag}, resp, performed);
      if (same_tag) begin
        job = plain_job(first.job.tag);
        env.submit(job, next);
      end
      repeat (chv_code_gen::pick(0, 200)) @(posedge env.ctl.clk);
      make_syndrome(env.code, 5, 0, e, s);
      env.send_syndrome(next, s);
      env.drain();
    end
  endtask

  // m_axis is held after the header of the tag until a correction beat has been stalled
  task automatic hold_correction(bit [7:0] tag, int done_before);
    do @(negedge env.ctl.clk);
    while (!(env.beats.size() > 0 && env.beat_tags[0] == tag) && env.results == done_before);
    env.knobs.sink_stall_pct = 100;

    while (env.results == done_before) begin
      @(negedge env.ctl.clk);
      if (env.results != done_before) break;
      if (env.beats.size() >= 2) begin
        while (!env.stalled_now && env.results == done_before) @(negedge env.ctl.clk);
        repeat (chv_code_gen::pick(0, 6)) @(negedge env.ctl.clk);
        break;
      end

      // the knob is changed at the falling edge so that TREADY is high for exactly one cycle
      env.knobs.sink_stall_pct = 0;
      @(negedge env.ctl.clk);
      env.knobs.sink_stall_pct = 100;
    end
    env.knobs.sink_stall_pct = 0;
  endtask

  // aborts while decoding, in plain BP and in trials
  task automatic abort_running();
    chv_prior_gen pgen = new();
    plain_setup();
    clear_counters();
    for (int i = 0; i < scale(16); i++) begin
      chv_job job = search_job(chv_code_gen::pick(1, SNAPSHOTS));
      chv_expect exp;
      int unsigned performed;
      bit [1:0] resp;
      int done_before;
      job.tag = 8'h30 + i;
      job.max_iter = chv_code_gen::pick(4, 40);
      job.trial_iter = chv_code_gen::pick(2, 10);
      if (!pgen.randomize()) chv_log::error("prior randomize failed");
      run_job(job, pgen, 30, 1, exp);
      exp.abort_after = -1;
      wait (exp.packet.finished);
      done_before = env.results;
      fork
        hold_correction(job.tag, done_before);
        begin
          repeat (chv_code_gen::pick(0, (job.max_iter + job.budget * job.trial_iter / 2) * env.code.ic()))
            @(posedge env.ctl.clk);
          env.axil.write(`CHV_REG_ABORT, {24'd0, job.tag}, resp, performed);
          exp.abort_cycle = performed;
          env.drain();
        end
      join_any
    end
    check_perf("abort_running");
  endtask

  task automatic synd_missing();
    int code_n[3] = '{100, 100, 200};
    int code_m[3] = '{70, 40, 150};
    chv_expect jobs[3];
    chv_packet packets[3];
    bit e[];
    bit s[3][];

    foreach (code_m[size]) begin
      chv_packet stray;
      bit [31:0] stray_before;
      int beats;
      plain_setup(code_n[size], code_m[size]);
      env.knobs.quiet();
      beats = (env.code.m + 63) / 64;

      // packet 1 lost
      for (int i = 0; i < 3; i++) begin
        chv_job job = plain_job(8'h41 + i);
        make_syndrome(env.code, 5, 0, e, s[i]);
        env.submit(job, jobs[i]);
      end
      jobs[0].fixed = chv_model::rejected(8'h41, ERR_SYND_MISSING);
      jobs[0].check_bound = 0;
      env.send_syndrome(jobs[1], s[1]);
      env.cov.packet(2, beats);
      env.send_syndrome(jobs[2], s[2]);
      env.drain();

      // TLAST of packet 1 lost
      for (int i = 0; i < 3; i++) begin
        chv_job job = plain_job(8'h51 + i);
        make_syndrome(env.code, 5, 0, e, s[i]);
        env.submit(job, jobs[i]);
        packets[i] = new(8'h51 + i, s[i], env.code.m);
      end
      foreach (packets[1].words[b]) packets[0].words.push_back(packets[1].words[b]);
      packets[0].last_beat = packets[0].words.size() - 1;
      jobs[0].fixed = chv_model::rejected(8'h51, ERR_SYND_LENGTH);
      jobs[0].check_bound = 0;
      jobs[1].fixed = chv_model::rejected(8'h52, ERR_SYND_MISSING);
      jobs[1].check_bound = 0;
      env.attach_syndrome(jobs[0], s[0], packets[0]);
      env.cov.packet(3, packets[0].words.size());
      env.attach_syndrome(jobs[2], s[2], packets[2]);
      env.cov.packet(2, beats);
      env.drain();

      // stray tag ahead of the real packet
      env.reg_read(`CHV_REG_CNT_STRAY, stray_before);
      plain_submit(8'h61, jobs[0], s[0]);
      make_syndrome(env.code, 5, 0, e, s[1]);
      stray = new(8'h62, s[1], env.code.m);
      env.source.queue.push_back(stray);
      env.cov.packet(1, stray.words.size());
      env.send_syndrome(jobs[0], s[0]);
      env.drain();
      env.expect_reg(`CHV_REG_CNT_STRAY, 32'hffffffff, stray_before + 1,
                     $sformatf("stray packet count, %0d-beat packets", beats));
    end
  endtask

  task automatic synd_timeout();
    plain_setup();
    env.knobs.quiet();
    for (int value = 1; value <= 3; value++) begin
      chv_expect first;
      chv_expect second;
      chv_expect kept;
      int unsigned first_header;
      int unsigned second_header;
      int done_before;
      bit s[];
      env.reg_write(`CHV_REG_SYND_TIMEOUT, value);
      done_before = env.results;
      plain_submit(8'h60, first, s);
      plain_submit(8'h61, second, s);
      first.fixed = chv_model::rejected(8'h60, ERR_SYND_TIMEOUT);
      second.fixed = chv_model::rejected(8'h61, ERR_SYND_TIMEOUT);
      first.check_bound = 0;
      second.check_bound = 0;
      wait_result_start(8'h60, done_before);
      first_header = env.ctl.cycle;
      wait_result_start(8'h61, done_before + 1);
      second_header = env.ctl.cycle;
      env.drain();
      if (first_header - first.submit_cycle < 256 * value || first_header - first.submit_cycle > 256 * value + 64)
        chv_log::error($sformatf("SYND_TIMEOUT %0d: first rejection header %0d cycles after its submit", value,
                                 first_header - first.submit_cycle));
      if (second_header - first_header < 256 * value - 8 || second_header - first_header > 256 * value + 64)
        chv_log::error($sformatf("SYND_TIMEOUT %0d: second rejection header %0d cycles after the first", value,
                                 second_header - first_header));

      // a packet that starts in time is taken
      plain_run(8'h62, kept);
      env.drain();

      // a disabled timeout rejects nothing
      env.reg_write(`CHV_REG_SYND_TIMEOUT, 0);
      done_before = env.results;
      plain_submit(8'h63, kept, s);
      repeat (256 * value + 300) @(posedge env.ctl.clk);
      if (env.results != done_before) chv_log::error("a job was rejected with the timeout disabled");
      env.send_syndrome(kept, s);
      env.drain();
    end
  endtask

  // syndrome time-out against packets that the block holds back
  chv_code held_code;
  int held_prior[];
  int unsigned ready_cycles[$];
  int unsigned response_cycles[$];

  // At a packet boundary with a waiting job, s_axis_tready is high exactly in the cycles that count
  // toward the oldest waiting job's limit, so the recorded cycles give the count at the port.
  task automatic record_ready();
    bit bvalid_before = 0;
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n && env.source.vif.tready) ready_cycles.push_back(env.ctl.cycle);
      if (env.axil.vif.bvalid && !bvalid_before) response_cycles.push_back(env.ctl.cycle);
      bvalid_before = env.axil.vif.bvalid;
    end
  endtask

  // a write is performed in the cycle before its s_axil_bvalid rises
  task automatic perform_cycle(int unsigned accepted, output int unsigned cycle);
    cycle = 0;
    @(posedge env.ctl.clk);
    foreach (response_cycles[i]) begin
      if (response_cycles[i] > accepted) begin
        cycle = response_cycles[i] - 1;
        break;
      end
    end
    if (cycle == 0) chv_log::error($sformatf("no write response after the write accepted in cycle %0d", accepted));
  endtask

  function automatic void ready_span(int unsigned from, int unsigned to, output int count,
                                     output int unsigned first, output int unsigned last);
    count = 0;
    first = 0;
    last = 0;
    foreach (ready_cycles[i]) begin
      if (ready_cycles[i] < from || ready_cycles[i] > to) continue;
      if (count == 0) first = ready_cycles[i];
      last = ready_cycles[i];
      count++;
    end
  endfunction

  task automatic header_of(bit [7:0] tag, output int unsigned cycle);
    int waited = 0;
    do begin
      @(posedge env.ctl.clk);
      waited++;
    end while (!(env.rvif.tvalid && env.rvif.tready && env.rvif.tuser == tag) && waited < 100000);
    cycle = env.ctl.cycle;
    if (waited >= 100000) chv_log::error($sformatf("no result header of tag %0d", tag));
  endtask

  // a packet presented from the given cycle on, beat after beat, with taken zero when its first beat
  // was not taken
  task automatic offer_at(chv_packet packet, int unsigned cycle, output int unsigned taken);
    virtual chv_synd_if vif = env.source.vif;
    taken = 0;
    do @(posedge vif.clk); while (env.ctl.cycle + 1 < cycle);
    if (env.ctl.cycle + 1 != cycle)
      chv_log::error($sformatf("a beat meant for cycle %0d was presented in cycle %0d", cycle, env.ctl.cycle + 1));
    for (int b = 0; b <= packet.last_beat; b++) begin
      int waited = 0;
      vif.tdata <= packet.words[b];
      vif.tuser <= {b == packet.last_beat ? packet.bitcount[15:0] : 16'd0, packet.tag};
      vif.tlast <= b == packet.last_beat;
      vif.tvalid <= 1;
      do begin
        @(posedge vif.clk);
        waited++;
      end while (!vif.tready && waited < 1000);
      if (!vif.tready) return;
      if (b == 0) begin
        taken = env.ctl.cycle;
        packet.started = 1;
        packet.first_cycle = env.ctl.cycle;
      end
    end
    vif.tvalid <= 0;
    vif.tlast <= 0;
    packet.last_cycle = env.ctl.cycle;
    packet.last_stalls = env.ctl.stalls;
    packet.finished = 1;

    // The drop of valid must settle before the syndrome source drives the port, because two
    // assignments in one time step land in an order that differs between simulators.
    @(posedge vif.clk);
  endtask

  // a reset clears a beat that no job takes, because its valid must not drop
  task automatic held_recover();
    pulse_reset(4);
    setup(held_code, held_prior);
  endtask

  // plain BP runs all its sweeps without satisfying the syndrome
  function automatic chv_job long_job(bit [7:0] tag, output bit s[], input int sweeps = 60);
    chv_job job = plain_job(tag);
    int prior[];
    job.max_iter = sweeps;
    env.priors_of(job.prior_buffer, env.code.n, prior);
    for (int attempt = 0; attempt < 200; attempt++) begin
      chv_model model = new(env.code);
      chv_result res;
      bit e[];
      make_syndrome(env.code, 20, 1, e, s);
      res = model.decode(job, prior, s);
      if (res.status == ST_INVALID && res.sweeps == sweeps) return job;
    end
    chv_log::error($sformatf("no syndrome found that plain BP leaves unsatisfied for %0d sweeps", sweeps));
    return job;
  endfunction

  function automatic chv_job short_job(bit [7:0] tag);
    chv_job job = plain_job(tag);
    job.max_iter = 3;
    return job;
  endfunction

  // A long job and a short one fill both buffers, and the packets of two more jobs are offered behind
  // them at once.
  task automatic held_packets(int units);
    chv_expect jobs[4];
    chv_packet packets[4];
    chv_job job;
    bit s[4][];
    int held;
    int waited = 0;

    env.reg_write(`CHV_REG_SYND_TIMEOUT, units);
    clear_counters();
    job = long_job(8'h50, s[0]);
    for (int i = 1; i < 4; i++) begin
      bit e[];
      make_syndrome(env.code, 5, 0, e, s[i]);
    end
    foreach (packets[i]) packets[i] = new(8'h50 + i, s[i], env.code.m);

    env.submit(job, jobs[0]);
    foreach (packets[i]) env.source.queue.push_back(packets[i]);
    for (int i = 0; i < 4; i++) begin
      if (i > 0) env.submit(short_job(8'h50 + i), jobs[i]);
      jobs[i].synd = s[i];
      jobs[i].packet = packets[i];
      env.cov.packet(0, packets[i].words.size());
    end
    env.drain();

    while (!(packets[2].finished && packets[3].finished) && waited < 4 * 256 * units) begin
      @(posedge env.ctl.clk);
      waited++;
    end
    if (packets[2].started) begin
      held = int'(packets[2].first_cycle - packets[1].last_cycle) - 1;
      chv_log::info($sformatf("held packets: third packet held %0d cycles, fourth %0d", held,
                              packets[3].started ? int'(packets[3].first_cycle - packets[2].last_cycle) - 1 : -1));
      if (held <= 256 * units)
        chv_log::error($sformatf("the third packet was held only %0d cycles, the case needs more than %0d", held,
                                 256 * units));
    end
    if (!packets[2].finished || !packets[3].finished) begin
      chv_log::error("a packet held back behind two busy buffers was still not taken after every result");
      held_recover();
      return;
    end
    env.expect_reg(`CHV_REG_CNT_STRAY, 32'hffffffff, 0, "stray packets after packets held back");
  endtask

  // Kinds: 0 no packet, 1 the job's first beat in its last counted cycle, 2 a younger job's first beat
  // in that cycle, 3 the younger job's first beat one cycle later, 4 the job's own first beat one cycle
  // later with the younger job waiting.
  task automatic timeout_probe(int units, int kind, bit [7:0] tag);
    chv_expect held;
    chv_expect younger;
    chv_packet packet;
    bit s_held[];
    bit s_younger[];
    bit e[];
    bit [31:0] stray_before;
    int unsigned performed;
    int unsigned expiry;
    int unsigned taken;
    bit own = kind == 1 || kind == 4;
    int late = kind == 3 || kind == 4;
    string what = $sformatf("SYND_TIMEOUT %0d, case %0d", units, kind);

    env.reg_write(`CHV_REG_SYND_TIMEOUT, units);
    env.reg_read(`CHV_REG_CNT_STRAY, stray_before);
    make_syndrome(env.code, 5, 0, e, s_held);
    make_syndrome(env.code, 5, 0, e, s_younger);

    env.submit(short_job(tag), held);
    held.synd = s_held;
    if (kind >= 2) begin
      env.submit(short_job(tag + 1), younger);
      younger.synd = s_younger;
    end
    perform_cycle(held.submit_cycle, performed);
    expiry = performed + 256 * units;
    if (kind != 1) begin
      held.fixed = chv_model::rejected(tag, kind == 2 ? ERR_SYND_MISSING : ERR_SYND_TIMEOUT);
      held.check_bound = 0;
    end

    if (kind == 0) begin
      int count;
      int unsigned first;
      int unsigned last;
      int unsigned header;
      header_of(tag, header);
      env.drain();
      ready_span(held.submit_cycle - 2, header, count, first, last);
      if (count != 256 * units || first != performed + 1 || last != expiry)
        chv_log::error($sformatf("%s: TREADY high in %0d cycles from %0d to %0d, expected %0d from %0d to %0d",
                                 what, count, first, last, 256 * units, performed + 1, expiry));
      if (header < expiry || header > expiry + 32)
        chv_log::error($sformatf("%s: rejection header in cycle %0d, rejection due in cycle %0d", what, header,
                                 expiry));
      chv_log::info($sformatf("%s: rejection header %0d cycles after the last counted cycle", what,
                              int'(header - expiry)));
    end else begin
      if (own) packet = new(tag, s_held, env.code.m);
      else packet = new(tag + 1, s_younger, env.code.m);
      offer_at(packet, expiry + late, taken);
      if (taken != expiry + late)
        chv_log::error($sformatf("%s: first beat presented in cycle %0d taken in cycle %0d", what, expiry + late,
                                 taken));
      if (!packet.finished) begin
        chv_log::error($sformatf("%s: packet not taken", what));
        held_recover();
        return;
      end
      if (kind == 4) begin
        env.cov.packet(1, packet.words.size());
        env.send_syndrome(younger, s_younger);
      end else begin
        if (own) held.packet = packet;
        else younger.packet = packet;
        env.cov.packet(kind == 2 ? 2 : 0, packet.words.size());
      end
      env.drain();
    end
    env.expect_reg(`CHV_REG_CNT_STRAY, 32'hffffffff, stray_before + (kind == 4), what);
  endtask

  // A job is held back while both buffers are in use and its packet never comes. Its limit counts only
  // from the end of the blocking job's decoding.
  task automatic held_then_withheld(int units);
    chv_expect first;
    chv_expect second;
    chv_expect third;
    bit s_first[];
    bit s_second[];
    bit e[];
    int unsigned first_header;
    int unsigned third_header;
    int unsigned third_performed;
    int unsigned least_free;
    int unsigned counted_first;
    int unsigned counted_last;
    int count;
    string what = $sformatf("held then withheld, SYND_TIMEOUT %0d", units);

    env.reg_write(`CHV_REG_SYND_TIMEOUT, units);
    env.submit(long_job(8'h90, s_first), first);
    env.send_syndrome(first, s_first);
    make_syndrome(env.code, 5, 0, e, s_second);
    env.submit(short_job(8'h91), second);
    env.send_syndrome(second, s_second);
    env.submit(short_job(8'h92), third);
    third.fixed = chv_model::rejected(8'h92, ERR_SYND_TIMEOUT);
    third.check_bound = 0;
    header_of(8'h90, first_header);
    header_of(8'h92, third_header);
    env.drain();

    if (!second.packet.finished || second.packet.last_cycle >= third.submit_cycle) begin
      chv_log::error($sformatf("%s: the second packet was not in before the third submit", what));
      return;
    end

    // sixty sweeps take at least W cycles each
    least_free = first.packet.last_cycle + 60 * env.code.w;
    perform_cycle(third.submit_cycle, third_performed);
    ready_span(third_performed + 1, third_header, count, counted_first, counted_last);
    chv_log::info($sformatf("%s: %0d counted cycles from %0d to %0d, headers in %0d and %0d", what, count,
                            counted_first, counted_last, first_header, third_header));
    if (count != 256 * units || counted_last - counted_first + 1 != count)
      chv_log::error($sformatf("%s: rejected after %0d counted cycles (from %0d to %0d), expected %0d in a row",
                               what, count, counted_first, counted_last, 256 * units));
    if (count > 0 && counted_first < least_free)
      chv_log::error($sformatf("%s: a cycle counted in %0d, before the blocking job could end (%0d)", what,
                               counted_first, least_free));

    // the decoding has ended by the cycle of its header's first beat, so a buffer is free from the next cycle
    if (count > 0 && counted_first > first_header + 1)
      chv_log::error($sformatf("%s: first counted cycle %0d, the blocking job's header in %0d", what,
                               counted_first, first_header));
    if (count > 0 && (third_header < counted_last || third_header > counted_last + 32))
      chv_log::error($sformatf("%s: rejection header in cycle %0d, last counted cycle %0d", what, third_header,
                               counted_last));
  endtask

  task automatic synd_timeout_held();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    name = "synd_timeout_held";

    // one check per row, so that sixty sweeps take thousands of cycles
    gen.n = 96;
    gen.m = 48;
    gen.max_checks = 1;
    gen.idle_pct = 0;
    held_code = gen.build();
    if (!pgen.randomize()) chv_log::error("prior randomize failed");
    pgen.build(held_code.n, held_prior);
    setup(held_code, held_prior);
    if (env.code == null) return;
    env.knobs.quiet();
    chv_log::info($sformatf("held table: N %0d M %0d W %0d", env.code.n, env.code.m, env.code.w));
    fork
      record_ready();
    join_none

    held_packets(1);
    for (int units = 1; units <= 2; units++)
      for (int kind = 0; kind < 5; kind++) timeout_probe(units, kind, 8'h60 + 16 * (units - 1) + 2 * kind);
    held_then_withheld(2);
  endtask

  // syndrome time-out with the limit written while a job waits, and the cycles that free a buffer
  int unsigned header_cycles[$];
  int unsigned header_taken[$];
  bit [7:0] header_tags[$];
  int unsigned write_lead;
  bit hold_headers;

  // the first cycle in which each result header is valid, and the cycle in which it is taken
  task automatic record_headers();
    bit in_packet = 0;
    forever begin
      @(posedge env.ctl.clk);
      if (!env.ctl.rst_n) begin
        if (header_taken.size() < header_cycles.size()) header_taken.push_back(0);
        in_packet = 0;
        continue;
      end
      if (env.rvif.tvalid && !in_packet) begin
        header_cycles.push_back(env.ctl.cycle);
        header_tags.push_back(env.rvif.tuser);
        in_packet = 1;
      end
      if (env.rvif.tvalid && env.rvif.tready && header_taken.size() < header_cycles.size())
        header_taken.push_back(env.ctl.cycle);
      if (env.rvif.tvalid && env.rvif.tready && env.rvif.tlast) in_packet = 0;
    end
  endtask

  function automatic int unsigned header_valid(bit [7:0] tag, int unsigned after, output int unsigned taken);
    taken = 0;
    foreach (header_cycles[i]) begin
      if (header_tags[i] != tag || header_cycles[i] <= after) continue;
      if (i < header_taken.size()) taken = header_taken[i];
      return header_cycles[i];
    end
    chv_log::error($sformatf("no result header of tag %0d after cycle %0d", tag, after));
    return 0;
  endfunction

  // While hold_headers is set, m_axis_tready stays low for the first cycles of every result packet, so
  // that a header is valid for some cycles before it is taken.
  task automatic stall_headers(int cycles);
    int held = 0;
    bit flowing = 0;
    forever begin
      @(negedge env.ctl.clk);
      if (!hold_headers) begin
        env.knobs.sink_stall_pct = 0;
        held = 0;
        flowing = 0;
      end else if (!flowing) begin
        env.knobs.sink_stall_pct = 100;
        if (env.rvif.tvalid) held++;
        if (held >= cycles) begin
          env.knobs.sink_stall_pct = 0;
          flowing = 1;
        end
      end else if (env.rvif.tvalid && env.rvif.tready && env.rvif.tlast) begin
        env.knobs.sink_stall_pct = 100;
        held = 0;
        flowing = 0;
      end
    end
  endtask

  task automatic write_performed(bit [11:0] addr, bit [31:0] data, output int unsigned performed);
    bit [1:0] resp;
    int unsigned accepted;
    env.axil.write(addr, data, resp, accepted);
    if (resp != 2'b00) chv_log::error($sformatf("register write %03h: response %0d", addr, resp));
    perform_cycle(accepted, performed);
  endtask

  // cycles from the issue of an idle register write to its perform cycle
  task automatic measure_lead();
    int unsigned issued;
    int unsigned performed;
    @(posedge env.ctl.clk);
    issued = env.ctl.cycle;
    write_performed(`CHV_REG_SYND_TIMEOUT, 0, performed);
    write_lead = performed - issued;
    chv_log::info($sformatf("a register write is performed %0d cycles after its issue", write_lead));
  endtask

  task automatic write_at(bit [11:0] addr, bit [31:0] data, int unsigned target, output int unsigned performed);
    if (env.ctl.cycle + write_lead >= target)
      chv_log::error($sformatf("write to %03h for cycle %0d issued too late, in cycle %0d", addr, target,
                               env.ctl.cycle));
    do @(posedge env.ctl.clk); while (env.ctl.cycle + write_lead < target);
    write_performed(addr, data, performed);
    if (performed != target)
      chv_log::error($sformatf("write to %03h aimed at cycle %0d performed in cycle %0d", addr, target, performed));
  endtask

  // The time-out rule of the specification, cycle by cycle, for a lone job submitted in cycle performed.
  // The limit is old_limit until the write performed in cycle changed and new_limit from the next
  // cycle on, or, with abort set, the job is aborted in cycle changed. A rejection in that cycle comes first.
  function automatic void timeout_rule(int unsigned performed, int old_limit, int new_limit, int unsigned changed,
                                       bit abort, output int unsigned ends, output bit rejected);
    ends = 0;
    rejected = 0;
    for (int unsigned cycle = performed + 1; cycle <= performed + 256 * 8; cycle++) begin
      int limit = !abort && cycle > changed ? new_limit : old_limit;
      if (limit != 0 && cycle - performed >= 256 * limit) begin
        ends = cycle;
        rejected = 1;
        return;
      end
      if (abort && cycle == changed) begin
        ends = cycle;
        return;
      end
    end
  endfunction

  // A lone job whose packet never comes, with SYND_TIMEOUT written from old_limit to new_limit, or the job
  // aborted, in the cycle offset after its submit's perform cycle. TREADY must be high from the
  // cycle after the submit through the cycle in which the rule ends the job, and low after it.
  task automatic limit_case(int old_limit, int new_limit, int offset, bit abort, bit [7:0] tag);
    chv_expect exp;
    int unsigned performed;
    int unsigned changed;
    int unsigned ends;
    int unsigned header;
    int unsigned taken;
    int unsigned first;
    int unsigned last;
    int count;
    bit rejected;
    string what = abort ? $sformatf("SYND_TIMEOUT %0d, abort in counted cycle %0d", old_limit, offset)
                        : $sformatf("SYND_TIMEOUT %0d to %0d in counted cycle %0d", old_limit, new_limit, offset);

    env.drain();
    env.reg_write(`CHV_REG_SYND_TIMEOUT, old_limit);
    env.submit(short_job(tag), exp);
    exp.check_bound = 0;
    perform_cycle(exp.submit_cycle, performed);

    // the outcome must be known before the header can arrive
    timeout_rule(performed, old_limit, new_limit, performed + offset, abort, ends, rejected);
    exp.fixed = rejected ? chv_model::rejected(tag, ERR_SYND_TIMEOUT) : chv_model::aborted_early(tag);
    if (ends == 0) chv_log::error($sformatf("%s: the rule never ends the job", what));
    write_at(abort ? `CHV_REG_ABORT : `CHV_REG_SYND_TIMEOUT, abort ? tag : new_limit, performed + offset, changed);
    env.drain();

    header = header_valid(tag, performed, taken);
    ready_span(exp.submit_cycle - 2, header, count, first, last);
    chv_log::info($sformatf("%s: %s in counted cycle %0d, TREADY high in %0d cycles from %0d to %0d, header %0d",
                            what, rejected ? "rejected" : "aborted", ends - performed, count, first, last, header));
    if (count != ends - performed || first != performed + 1 || last != ends)
      chv_log::error($sformatf("%s: TREADY high in %0d cycles from %0d to %0d, expected %0d from %0d to %0d", what,
                               count, first, last, ends - performed, performed + 1, ends));
    if (header < ends || header > ends + 32)
      chv_log::error($sformatf("%s: header in cycle %0d, job %s in cycle %0d", what, header,
                               rejected ? "rejected" : "aborted", ends));
  endtask

  function automatic int quiet_ready(int unsigned from, int unsigned to);
    int count;
    int unsigned first;
    int unsigned last;
    if (to < from) return 0;
    ready_span(from, to, count, first, last);
    return count;
  endfunction

  function automatic int unsigned ready_after(int unsigned cycle);
    foreach (ready_cycles[i]) if (ready_cycles[i] > cycle) return ready_cycles[i];
    return 0;
  endfunction

  // Two jobs hold the buffers, one decoding and one with its whole syndrome that is aborted. The packets
  // of two more jobs wait at the boundary, and each first beat must be taken in the cycle in which a
  // header is first valid, while m_axis holds that header.
  task automatic release_at_header(int sweeps, bit [7:0] tag);
    chv_expect jobs[4];
    bit s[4][];
    bit e[];
    int unsigned waiting;
    int unsigned valid_first;
    int unsigned valid_second;
    int unsigned taken_first;
    int unsigned taken_second;
    string what = "buffers freed at the headers";

    env.submit(long_job(tag, s[0], sweeps), jobs[0]);
    env.send_syndrome(jobs[0], s[0]);
    wait (jobs[0].packet.finished);
    make_syndrome(env.code, 5, 0, e, s[1]);
    env.submit(short_job(tag + 1), jobs[1]);
    env.send_syndrome(jobs[1], s[1]);
    wait (jobs[1].packet.finished);
    env.reg_write(`CHV_REG_ABORT, tag + 1);
    jobs[1].fixed = chv_model::aborted_early(tag + 1);
    jobs[1].check_bound = 0;
    for (int i = 2; i < 4; i++) begin
      make_syndrome(env.code, 5, 0, e, s[i]);
      env.submit(short_job(tag + i), jobs[i]);
      env.send_syndrome(jobs[i], s[i]);
    end
    perform_cycle(jobs[3].submit_cycle, waiting);
    env.drain();

    valid_first = header_valid(tag, jobs[0].packet.last_cycle, taken_first);
    valid_second = header_valid(tag + 1, valid_first, taken_second);
    chv_log::info($sformatf("%s: headers valid from %0d and %0d, taken in %0d and %0d, next first beats in %0d and %0d",
                            what, valid_first, valid_second, taken_first, taken_second, jobs[2].packet.first_cycle,
                            jobs[3].packet.first_cycle));

    // the case needs both waiting jobs in before the first header, and both headers held
    if (waiting + 1 >= valid_first || taken_first <= valid_first || taken_second <= valid_second) begin
      chv_log::error($sformatf("%s: last job waits from %0d, headers valid from %0d and %0d, taken in %0d and %0d",
                               what, waiting + 1, valid_first, valid_second, taken_first, taken_second));
      return;
    end
    if (quiet_ready(jobs[1].packet.last_cycle + 1, valid_first - 1) != 0)
      chv_log::error($sformatf("%s: TREADY high between cycles %0d and %0d, with both buffers held", what,
                               jobs[1].packet.last_cycle + 1, valid_first - 1));
    if (jobs[2].packet.first_cycle != valid_first)
      chv_log::error($sformatf("%s: decoded job's header first valid in %0d, next first beat taken in %0d", what,
                               valid_first, jobs[2].packet.first_cycle));
    if (quiet_ready(jobs[2].packet.last_cycle + 1, valid_second - 1) != 0)
      chv_log::error($sformatf("%s: TREADY high between cycles %0d and %0d, with both buffers held", what,
                               jobs[2].packet.last_cycle + 1, valid_second - 1));
    if (jobs[3].packet.first_cycle != valid_second)
      chv_log::error($sformatf("%s: aborted job's header first valid in %0d, next first beat taken in %0d", what,
                               valid_second, jobs[3].packet.first_cycle));
  endtask

  // One job decodes and holds a buffer. The packet of the next job is driven by hand while a third job
  // waits, and TREADY must be high in the cycle after its TLAST. Kinds: 0 TLAST one beat early, 1 TLAST
  // one beat late, 2 the right length with the job aborted between its beats.
  task automatic release_after_tlast(int sweeps, int kind, bit [7:0] tag);
    chv_expect jobs[3];
    chv_packet packet;
    bit s[3][];
    bit e[];
    int unsigned taken;
    int unsigned valid_first;
    int unsigned taken_first;
    int unsigned ready;
    string names[3] = '{"TLAST early", "TLAST late", "aborted while loading"};
    string what = $sformatf("buffer freed after TLAST, %s", names[kind]);

    env.submit(long_job(tag, s[0], sweeps), jobs[0]);
    env.send_syndrome(jobs[0], s[0]);
    wait (jobs[0].packet.finished);
    for (int i = 1; i < 3; i++) begin
      make_syndrome(env.code, 5, 0, e, s[i]);
      env.submit(short_job(tag + i), jobs[i]);
    end
    jobs[1].fixed = kind == 2 ? chv_model::aborted_early(tag + 1) : chv_model::rejected(tag + 1, ERR_SYND_LENGTH);
    jobs[1].check_bound = 0;

    packet = new(tag + 1, s[1], env.code.m);
    if (kind == 0) packet.last_beat = packet.last_beat - 1;
    if (kind == 1) begin
      packet.words.push_back(64'h0123_4567_89ab_cdef);
      packet.last_beat++;
    end
    jobs[1].synd = s[1];
    env.cov.packet(kind == 2 ? 1 : 3, packet.last_beat + 1);
    for (int b = 0; b <= packet.last_beat; b++) begin
      if (kind == 2 && b == packet.last_beat) begin
        env.reg_write(`CHV_REG_ABORT, tag + 1);
        repeat (3) @(posedge env.ctl.clk);
      end
      synd_beat(tag + 1, packet.words[b], b == packet.last_beat ? packet.bitcount[15:0] : 16'd0,
                b == packet.last_beat, taken);
    end

    // the hand-driven valid must drop before the source drives the port
    @(posedge env.ctl.clk);
    env.send_syndrome(jobs[2], s[2]);
    env.drain();

    valid_first = header_valid(tag, jobs[0].packet.last_cycle, taken_first);
    ready = ready_after(taken);
    chv_log::info($sformatf("%s: TLAST in %0d, TREADY high again in %0d, decoding job's header valid from %0d",
                            what, taken, ready, valid_first));
    if (valid_first <= taken + 1)
      chv_log::error($sformatf("%s: the decoding job's header came in %0d, before the probe in %0d", what,
                               valid_first, taken + 1));
    else if (ready != taken + 1)
      chv_log::error($sformatf("%s: TLAST in %0d, TREADY high again in %0d, expected %0d with a job waiting", what,
                               taken, ready, taken + 1));
  endtask

  task automatic synd_timeout_change();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    chv_code code;
    int prior[];
    int sweeps;
    name = "synd_timeout_change";

    // two-beat packets, and enough rows that a job outlasts the setup of the jobs behind it
    gen.n = 160;
    gen.m = 80;
    gen.max_checks = 2;
    code = gen.build();
    if (!pgen.randomize()) chv_log::error("prior randomize failed");
    pgen.build(code.n, prior);
    setup(code, prior);
    if (env.code == null) return;
    env.knobs.quiet();
    sweeps = 400 / env.code.w + 2;
    chv_log::info($sformatf("table: N %0d M %0d W %0d, blocking jobs of %0d sweeps", env.code.n, env.code.m,
                            env.code.w, sweeps));
    fork
      record_ready();
      record_headers();
      stall_headers(3);
    join_none
    measure_lead();

    // raised from zero
    limit_case(0, 1, 300, 0, 8'ha0);
    limit_case(0, 2, 300, 0, 8'ha1);

    // lowered
    limit_case(3, 2, 600, 0, 8'ha2);
    limit_case(3, 2, 300, 0, 8'ha3);
    limit_case(2, 1, 256, 0, 8'ha4);

    // raised
    limit_case(1, 2, 128, 0, 8'ha5);
    limit_case(1, 2, 255, 0, 8'ha6);
    limit_case(1, 2, 256, 0, 8'ha7);

    // abort in the time-out cycle and one cycle earlier
    limit_case(1, 1, 256, 1, 8'ha8);
    limit_case(1, 1, 255, 1, 8'ha9);

    env.reg_write(`CHV_REG_SYND_TIMEOUT, 0);
    hold_headers = 1;
    release_at_header(sweeps, 8'hb0);
    hold_headers = 0;
    for (int kind = 0; kind < 3; kind++) release_after_tlast(sweeps, kind, 8'hc0 + 4 * kind);
  endtask

  task automatic synd_bitcount();
    int counts[$];
    plain_setup(100, 70);
    counts = '{0, 69, 71, 64, 128, 134, 65535, 70 + 65536 / 2};
    foreach (counts[i]) begin
      chv_expect exp;
      chv_expect next;
      chv_job job = plain_job(8'h70 + i);
      chv_packet packet;
      bit e[];
      bit s[];
      make_syndrome(env.code, 5, 0, e, s);
      env.submit(job, exp);
      packet = new(job.tag, s, env.code.m);
      packet.bitcount = counts[i] & 16'hffff;
      exp.fixed = chv_model::rejected(job.tag, ERR_SYND_LENGTH);
      env.attach_syndrome(exp, s, packet);
      env.cov.packet(3, packet.words.size());
      plain_run(8'h80 + i, next);
      env.drain();
    end
  endtask

  task automatic packet_early();
    plain_setup();
    for (int i = 0; i < scale(6); i++) begin
      chv_expect exp;
      chv_job job = plain_job(8'h90 + i);
      chv_packet packet;
      bit e[];
      bit s[];
      int unsigned performed;
      bit [1:0] resp;
      make_syndrome(env.code, 5, 0, e, s);
      packet = new(job.tag, s, env.code.m);
      env.source.queue.push_back(packet);
      repeat (chv_code_gen::pick(10, 300)) @(posedge env.ctl.clk);
      if (packet.started) chv_log::error($sformatf("packet of tag %0d taken before its job was submitted", job.tag));
      env.submit(job, exp);
      exp.synd = s;
      exp.packet = packet;
      wait (packet.finished);
      if (packet.first_cycle < exp.submit_cycle)
        chv_log::error($sformatf("early packet taken in cycle %0d, submit performed in cycle %0d", packet.first_cycle,
                                 exp.submit_cycle));
      env.drain();
    end
  endtask

  task automatic commit_rules();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    chv_code good;
    chv_code padded;
    chv_expect exp;
    bit [31:0] refused;
    bit [63:0] junk[$];
    int prior[];
    void'(pgen.randomize());
    good = gen.build();
    junk.push_back(64'h0123_4567_89ab_cdef);

    // a table write after the commit undoes it
    env.load_table(good);
    env.commit(good);
    pgen.build(good.n, prior);
    env.load_priors(0, prior);
    env.load_priors(1, prior);
    expect_code_state(2'd2, 0, "prior writes leave the code committed");
    mem_write(chv_code::row_addr(0), junk, 2'b00, "table write after the commit");
    expect_code_state(2'd0, ERR_NOT_COMMITTED, "table write after the commit");
    uncommitted();
    plain_run(8'ha0, exp);
    env.drain();

    // a commit request while a job is queued is refused
    env.load_table(good);
    env.commit(good);
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h1f);
    env.reg_read(`CHV_REG_CNT_REFUSED, refused);
    begin
      bit s[];
      plain_submit(8'ha1, exp, s);
      exp.synd = s;
    end
    env.reg_write(`CHV_REG_CODE_COMMIT, good.w);
    env.expect_reg(`CHV_REG_CODE_STATUS, 32'h00ff0103, 32'h00000102, "commit request while a job is queued");
    env.expect_reg(`CHV_REG_CNT_REFUSED, 32'hffffffff, refused + 1, "refused commit count");
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h8, 32'h8, "refused interrupt bit");
    env.send_syndrome(exp, exp.synd);
    env.drain();
    env.commit(good);
    expect_code_state(2'd2, 0, "accepted commit after a refused one");
    env.expect_reg(`CHV_REG_CODE_STATUS, 32'h100, 32'h0, "refused bit after an accepted commit");

    // a table write during the check pass
    padded = new(good.n, good.m, good.w + 200 <= W_MAX ? good.w + 200 : W_MAX);
    for (int r = 0; r < good.w; r++) begin
      padded.layer_end[r] = good.layer_end[r];
      for (int d = 0; d < CPW; d++) padded.desc[r * CPW + d] = good.desc[r * CPW + d];
      for (int j = 0; j < LANES; j++) padded.slot[r * LANES + j] = good.slot[r * LANES + j];
    end
    env.load_table(padded);
    env.reg_write(`CHV_REG_CODE_N, padded.n);
    env.reg_write(`CHV_REG_CODE_M, padded.m);
    env.reg_write(`CHV_REG_CODE_COMMIT, padded.w);
    mem_write(chv_code::row_addr(0), junk, 2'b10, "table write during the check pass");
    accept_commit(padded);
    for (int i = 0; i < 3; i++) begin
      plain_run(8'ha2 + i, exp);
      env.drain();
    end

    // a prior write into the buffer of a queued job
    begin
      chv_job job = plain_job(8'ha8);
      bit [63:0] words[$];
      int other[];
      bit e[];
      bit s[];
      job.prior_buffer = chv_code_gen::pick(0, 1);
      make_syndrome(env.code, 5, 0, e, s);
      env.submit(job, exp);
      for (int b = 0; b < 4; b++) words.push_back({$urandom, $urandom});
      mem_write(`CHV_AXI_PRIOR0_BASE + job.prior_buffer * 20'h10000, words, 2'b10, "prior write to a used buffer");
      pgen.build(env.code.n, other);
      env.load_priors(!job.prior_buffer, other);
      env.send_syndrome(exp, s);
      env.drain();
      job = plain_job(8'ha9);
      job.prior_buffer = !exp.job.prior_buffer;
      make_syndrome(env.code, 5, 0, e, s);
      env.submit(job, exp);
      env.send_syndrome(exp, s);
      job = plain_job(8'haa);
      job.prior_buffer = !exp.job.prior_buffer;
      env.submit(job, exp);
      env.send_syndrome(exp, s);
      env.drain();
    end

    // length of the check pass, on a table with 200 idle rows, with one check too many and with N = 0
    begin
      chv_code missing = padded.copy();
      missing.m = padded.m + 1;
      commit_time(padded, padded.n, "table that passes");
      commit_time(missing, missing.n, "table that misses a check");
      commit_time(padded, 0, "N of zero");
      env.commit(padded);
    end
  endtask

  // cycles of the check pass by the commit time of the interface specification
  function automatic int pass_cycles(chv_code code, byte fault, int fault_row);
    int forward = 0;
    if (fault == ERR_DIMS) return 2;
    for (int r = 0; r < code.w; r++) begin
      int cycles = 1;
      for (int d = 0; d < CPW; d++) if (code.desc_valid(r, d)) cycles = d + 1;
      forward += cycles;
      if (fault != ERR_NONE && fault != ERR_EDGES && fault != ERR_CHECK_MISSING && r == fault_row)
        return forward + 6;
    end
    return (fault == ERR_NONE) ? forward + code.w + 13 : forward + 7;
  endfunction

  // A commit request is performed in the cycle after its write is accepted, and the commit
  // interrupt follows the end of the pass by two cycles, so irq rises pass_cycles + 3 cycles
  // after the acceptance. Nothing else may use the register port meanwhile.
  task automatic commit_time(chv_code code, int reg_n, string what);
    byte fault;
    int row;
    int index;
    int unsigned performed;
    int unsigned raised;
    bit [1:0] resp;
    code.check_pass(fault, row, index);
    if (reg_n != code.n) fault = ERR_DIMS;
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h0);
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h1f);
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h1 << `CHV_IRQ_COMMIT);
    env.reg_write(`CHV_REG_CODE_N, reg_n);
    env.reg_write(`CHV_REG_CODE_M, code.m);
    fork
      env.axil.write(`CHV_REG_CODE_COMMIT, code.w, resp, performed);
      begin
        do @(posedge env.ctl.clk); while (!env.ctl.irq);
        raised = env.ctl.cycle;
      end
    join
    if (int'(raised - performed) != pass_cycles(code, fault, row) + 3)
      chv_log::error($sformatf("commit of a %s: irq %0d cycles after the commit write, expected %0d", what,
                               int'(raised - performed), pass_cycles(code, fault, row) + 3));
    expect_code_state(fault == ERR_NONE ? 2'd2 : 2'd3, fault, what);
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h0);
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h1f);
    uncommitted();
  endtask

  task automatic axi_bursts();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    chv_code first;
    chv_code second;
    chv_expect exp;
    bit [63:0] words[$];
    int prior[];
    int bad;
    int row_bytes = 4 * LANES;
    void'(pgen.randomize());
    first = gen.build();
    env.load_table(first);
    env.commit(first);
    pgen.build(first.n, prior);
    env.load_priors(0, prior);
    env.load_priors(1, prior);

    // unsupported bursts write nothing
    for (int b = 0; b < 3; b++) words.push_back({$urandom, $urandom});
    mem_write(chv_code::row_addr(0), words, 2'b10, "FIXED burst", 2'b00);
    mem_write(chv_code::row_addr(0), words, 2'b10, "WRAP burst", 2'b10);
    mem_write(chv_code::row_addr(0), words, 2'b10, "reserved burst type", 2'b11);
    for (int size = 0; size < 8; size++)
      if (size != 3) mem_write(chv_code::row_addr(0), words, 2'b10, $sformatf("burst of size %0d", size), 2'b01, size);
    mem_write(`CHV_AXI_PRIOR0_BASE, words, 2'b10, "FIXED burst to the priors", 2'b00);
    mem_write(`CHV_AXI_PRIOR1_BASE, words, 2'b10, "4-byte burst to the priors", 2'b01, 3'd2);
    expect_code_state(2'd2, 0, "unsupported bursts leave the table alone");
    for (int i = 0; i < 2; i++) begin
      plain_run(8'hb0 + i, exp, i);
      env.drain();
    end

    // a burst over the reserved bytes of row 0 into row 1
    second = gen.build();
    words.delete();
    for (int beat = 0; beat < 2 * row_bytes / 8; beat++)
      words.push_back(beat < row_bytes / 8 ? second.row_beat(0, beat) : second.row_beat(1, beat - row_bytes / 8));
    if (second.w >= 2) begin
      mem_write(chv_code::row_addr(0), words, LANES > 8 ? 2'b10 : 2'b00, "burst over reserved bytes");
      for (int r = 2; r < second.w; r++) begin
        bit [63:0] row[$];
        for (int beat = 0; beat < chv_code::row_beats(); beat++) row.push_back(second.row_beat(r, beat));
        mem_write(chv_code::row_addr(r), row, 2'b00, "row write");
      end
      env.commit(second);
      pgen.build(second.n, prior);
      env.load_priors(0, prior);
      env.load_priors(1, prior);
      for (int i = 0; i < 3; i++) begin
        plain_run(8'hb4 + i, exp);
        env.drain();
      end
    end

    // past the end of a prior buffer
    gen.n = N_MAX;
    first = gen.build();
    env.load_table(first);
    env.commit(first);
    pgen.build(N_MAX, prior);
    env.load_priors(0, prior);
    begin
      bit [63:0] tail[$];
      bit [63:0] word = 0;
      for (int i = 0; i < 8; i++) begin
        byte unsigned raw = chv_code_gen::pick(0, 255);
        env.shadow[0][N_MAX - 8 + i] = raw;
        word[8*i+:8] = raw;
      end
      tail.push_back(word);
      tail.push_back({$urandom, $urandom});
      mem_write(`CHV_AXI_PRIOR0_BASE + N_MAX - 8, tail, 2'b10, "burst past the end of prior buffer 0");
      mem_write(20'h40000, tail, 2'b10, "burst into the gap after the table");
      mem_write(20'ha0000, tail, 2'b10, "burst above the prior buffers");
    end
    for (int i = 0; i < 2; i++) begin
      chv_job job = plain_job(8'hb8 + i);
      bit e[];
      bit s[];
      job.prior_buffer = 0;
      make_syndrome(env.code, 1, 0, e, s);
      env.submit(job, exp);
      env.send_syndrome(exp, s);
      env.drain();
    end

    // reads
    begin
      int lengths[4] = '{1, 2, 16, 256};
      foreach (lengths[i]) begin
        env.axi.read(20'h00000 + 8 * i, lengths[i], bad);
        if (bad != 0) chv_log::error($sformatf("read burst of %0d beats: %0d bad beats", lengths[i], bad));
      end
    end
  endtask

  task automatic queue_full();
    chv_expect waiting[$];
    chv_expect exp;
    bit [31:0] refused;
    plain_setup();
    env.knobs.quiet();
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h1f);
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h8);
    env.reg_read(`CHV_REG_CNT_REFUSED, refused);
    for (int i = 0; i < JOBQ_DEPTH; i++) begin
      bit s[];
      plain_submit(8'hc0 + i, exp, s);
      exp.synd = s;
      waiting.push_back(exp);
    end
    env.expect_reg(`CHV_REG_STATUS, 32'h97, {24'd0, 1'b1, 2'd0, 1'b1, 1'b0, 3'(JOBQ_DEPTH)}, "four jobs waiting");
    if (env.ctl.irq) chv_log::error("irq high before the refused submit");
    begin
      chv_job job = plain_job(8'hcf);
      env.submit(job, exp, 1);
    end
    env.expect_reg(`CHV_REG_CNT_REFUSED, 32'hffffffff, refused + 1, "refused submit count");
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h1f, 32'h8, "refused interrupt bit alone");
    if (!env.ctl.irq) chv_log::error("irq low with the refused bit set and enabled");
    foreach (waiting[i]) env.send_syndrome(waiting[i], waiting[i].synd);
    env.drain();
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h0);
    plain_run(8'hcf, exp);
    env.drain();
  endtask

  task automatic settings_errors();
    chv_expect exp;
    chv_job cases[$];
    int large_k[3] = '{K_MAX + 1, 20, 31};
    plain_setup();

    // out of range, then the legal limits
    begin
      chv_job job = plain_job(0);
      job.max_iter = 0;
      cases.push_back(job);
      job = plain_job(0);
      job.depth = 1;
      job.k = 1;
      job.budget = 1;
      job.trial_iter = 0;
      cases.push_back(job);
      for (int depth = SNAPSHOTS + 1; depth < 8; depth++) begin
        job = plain_job(0);
        job.depth = depth;
        cases.push_back(job);
      end
      foreach (large_k[i]) begin
        job = plain_job(0);
        job.k = large_k[i];
        cases.push_back(job);
      end
      for (int window = 0; window < 16; window++) begin
        if (window >= 1 && window <= HIST) continue;
        job = plain_job(0);
        job.window = window;
        cases.push_back(job);
      end
      job = plain_job(0);
      job.depth = 0;
      job.trial_iter = 0;
      cases.push_back(job);
      job = plain_job(0);
      job.depth = SNAPSHOTS;
      job.k = K_MAX;
      job.window = HIST;
      job.max_iter = 255;
      job.budget = 1;
      job.trial_iter = 1;
      cases.push_back(job);
      job = plain_job(0);
      job.window = 1;
      job.k = 0;
      job.depth = 7;
      cases.push_back(job);
    end
    foreach (cases[i]) begin
      cases[i].tag = 8'hd0 + i;
      env.submit(cases[i], exp);
      if (exp.fixed == null) begin
        bit e[];
        bit s[];
        make_syndrome(env.code, 5, 0, e, s);
        env.send_syndrome(exp, s);
      end
      env.drain();
    end

    // not committed comes before settings
    begin
      bit [63:0] junk[$];
      chv_job job = plain_job(8'hef);
      junk.push_back(0);
      mem_write(chv_code::row_addr(0), junk, 2'b00, "table write");
      uncommitted();
      job.window = 0;
      env.submit(job, exp);
      env.drain();
    end
  endtask

  // widest rows at each build's limits
  function chv_code packed_table(bit over);
    chv_code code;
    if (large_build()) begin
      int rows = over ? 316 : 315;
      code = new(N_MAX, 4 * rows + (over ? 0 : 1), rows + (over ? 0 : 1));
      for (int r = 0; r < rows; r++) begin
        for (int d = 0; d < 4; d++) code.set_desc(r, d, 4 * r + d, 13);
        for (int j = 0; j < 52; j++) code.set_slot(r, j, j + LANES * ((r + 5 * j) % (N_MAX / LANES)));
        code.layer_end[r] = 1;
      end
      if (!over) begin
        code.set_desc(rows, 0, 4 * rows, 4);
        for (int j = 0; j < 4; j++) code.set_slot(rows, j, j + LANES * ((3 * rows + j) % (N_MAX / LANES)));
        code.layer_end[rows] = 1;
      end
    end else begin
      code = new(N_MAX, 456, W_MAX);
      for (int r = 0; r < 456; r++) begin
        int weight = over || r < 455 ? 9 : 1;
        code.set_desc(r, 0, r, weight);
        for (int j = 0; j < weight; j++) code.set_slot(r, j, j + LANES * ((3 * r + 7 * j) % (N_MAX / LANES)));
        code.layer_end[r] = 1;
      end
    end
    return code;
  endfunction

  task automatic worst_packing();
    chv_code code;
    chv_prior_gen pgen = new();
    int prior[];
    code = packed_table(1);
    env.load_table(code);
    env.commit(code);
    code = packed_table(0);
    chv_log::info($sformatf("packed table: N %0d M %0d W %0d", code.n, code.m, code.w));
    env.load_table(code);
    env.commit(code);
    if (env.code == null) return;
    if (env.code.edges != E_MAX) chv_log::error($sformatf("packed table has %0d edges", env.code.edges));
    if (!pgen.randomize() with { strength inside {[10:31]}; flip_pct <= 5; }) chv_log::error("prior randomize failed");
    pgen.build(code.n, prior);
    env.load_priors(0, prior);
    env.load_priors(1, prior);
    clear_counters();
    for (int i = 0; i < 3; i++) begin
      chv_job job = plain_job(8'he0 + i);
      chv_expect exp;
      bit e[];
      bit s[];
      job.max_iter = chv_code_gen::pick(2, 6);
      make_syndrome(env.code, 1, i == 2, e, s);
      env.submit(job, exp);
      env.send_syndrome(exp, s);
    end
    env.drain();
    check_perf("worst_packing");
  endtask
  // reset in the middle of traffic on each port in turn
  task automatic reset_ports();
    virtual chv_axil_if lvif = env.axil.vif;
    virtual chv_axi_if avif = env.axi.vif;
    virtual chv_synd_if svif = env.source.vif;
    chv_code code;
    int prior[];
    chv_prior_gen pgen = new();
    plain_setup(200, 150);
    code = env.code;
    void'(pgen.randomize());
    pgen.build(code.n, prior);
    env.knobs.quiet();

    for (int where = 0; where < 4; where++) begin
      chv_expect exp;
      bit [63:0] tail[$];
      bit [7:0] tail_tag = 8'hee;
      bit [15:0] tail_count = 0;
      bit tail_done;
      bit [31:0] data;
      int unsigned taken;

      case (where)
        0: begin
          lvif.awaddr <= `CHV_REG_JOB_SEED;
          lvif.awvalid <= 1;
          do @(posedge lvif.clk); while (!lvif.awready);
          lvif.awvalid <= 0;
        end
        1: begin
          avif.awaddr <= chv_code::row_addr(1);
          avif.awlen <= 7;
          avif.awsize <= 3;
          avif.awburst <= 2'b01;
          avif.awvalid <= 1;
          do @(posedge avif.clk); while (!avif.awready);
          avif.awvalid <= 0;
          for (int b = 0; b < 3; b++) begin
            avif.wdata <= {$urandom, $urandom};
            avif.wstrb <= 8'hff;
            avif.wlast <= 0;
            avif.wvalid <= 1;
            do @(posedge avif.clk); while (!avif.wready);
            avif.wvalid <= 0;
          end
        end
        2: begin
          chv_packet packet;
          bit s[];
          plain_submit(8'h31, exp, s);
          packet = new(8'h31, s, code.m);
          synd_beat(8'h31, packet.words[0], 0, 0, taken);
          for (int b = 1; b < packet.words.size(); b++) tail.push_back(packet.words[b]);
          tail_tag = 8'h31;
          tail_count = packet.bitcount;
          svif.tdata <= tail[0];
          svif.tuser <= {tail.size() == 1 ? tail_count : 16'd0, tail_tag};
          svif.tlast <= tail.size() == 1;
          svif.tvalid <= 1;
        end
        default: begin
          plain_run(8'h32, exp);
          env.knobs.sink_stall_pct = 0;
          do @(posedge env.ctl.clk); while (!(env.rvif.tvalid && env.rvif.tready));
          env.knobs.sink_stall_pct = 100;
          repeat (2) @(posedge env.ctl.clk);
        end
      endcase

      @(posedge env.ctl.clk);
      env.ctl.rst_n <= 0;
      env.axil.idle();
      env.axi.idle();
      env.forget();
      env.source.flush = 0;
      if (tail.size() == 0) env.source.idle();
      repeat (chv_code_gen::pick(1, 5)) @(posedge env.ctl.clk);

      // every port presents a transfer in the first cycle after reset
      env.ctl.rst_n <= 1;
      lvif.araddr <= `CHV_REG_ID;
      lvif.arvalid <= 1;
      lvif.rready <= 1;
      lvif.awaddr <= `CHV_REG_JOB_SEED;
      lvif.awvalid <= 1;
      lvif.wdata <= where;
      lvif.wstrb <= 4'hf;
      lvif.wvalid <= 1;
      lvif.bready <= 1;
      avif.awid <= 4'h3;
      avif.awaddr <= chv_code::row_addr(0);
      avif.awlen <= 0;
      avif.awsize <= 3;
      avif.awburst <= 2'b01;
      avif.awvalid <= 1;
      avif.wdata <= code.row_beat(0, 0);
      avif.wstrb <= 8'hff;
      avif.wlast <= 1;
      avif.wvalid <= 1;
      avif.bready <= 1;
      avif.arid <= 4'h5;
      avif.araddr <= 0;
      avif.arlen <= 1;
      avif.arsize <= 3;
      avif.arburst <= 2'b01;
      avif.arvalid <= 1;
      avif.rready <= 1;
      if (tail.size() == 0) begin
        tail.push_back({$urandom, $urandom});
        svif.tdata <= tail[0];
        svif.tuser <= {16'd64, tail_tag};
        svif.tlast <= 1;
        svif.tvalid <= 1;
      end
      env.knobs.sink_stall_pct = 0;
      @(posedge env.ctl.clk);
      if (lvif.awready || lvif.wready || lvif.arready || avif.awready || avif.wready || avif.arready || svif.tready)
        chv_log::error($sformatf("reset %0d: a transfer was accepted in the first cycle after reset", where));

      // the held syndrome beats wait for a job
      tail_done = 0;
      fork
        begin
          for (int b = 0; b < tail.size(); b++) begin
            if (b > 0) begin
              svif.tdata <= tail[b];
              svif.tuser <= {b == tail.size() - 1 ? tail_count : 16'd0, tail_tag};
              svif.tlast <= b == tail.size() - 1;
              svif.tvalid <= 1;
            end
            do @(posedge svif.clk); while (!svif.tready);
            svif.tvalid <= 0;
            svif.tlast <= 0;
          end
          tail_done = 1;
        end
      join_none

      // the accesses complete
      fork
        begin
          while (!lvif.arready) @(posedge lvif.clk);
          lvif.arvalid <= 0;
          while (!lvif.rvalid) @(posedge lvif.clk);
          if (lvif.rdata != `CHV_ID_VALUE || lvif.rresp != 0)
            chv_log::error($sformatf("reset %0d: ID read after reset gave %08h", where, lvif.rdata));
          lvif.rready <= 0;
        end
        begin
          fork
            begin
              while (!lvif.awready) @(posedge lvif.clk);
              lvif.awvalid <= 0;
            end
            begin
              while (!lvif.wready) @(posedge lvif.clk);
              lvif.wvalid <= 0;
            end
          join
          do @(posedge lvif.clk); while (!lvif.bvalid);
          if (lvif.bresp != 0) chv_log::error($sformatf("reset %0d: register write response %0d", where, lvif.bresp));
          lvif.bready <= 0;
        end
        begin
          fork
            begin
              while (!avif.awready) @(posedge avif.clk);
              avif.awvalid <= 0;
            end
            begin
              while (!avif.wready) @(posedge avif.clk);
              avif.wvalid <= 0;
              avif.wlast <= 0;
            end
          join
          do @(posedge avif.clk); while (!avif.bvalid);
          if (avif.bresp != 0 || avif.bid != 4'h3)
            chv_log::error($sformatf("reset %0d: table write response %0d id %0d", where, avif.bresp, avif.bid));
          avif.bready <= 0;
        end
        begin
          int beats = 0;
          while (!avif.arready) @(posedge avif.clk);
          avif.arvalid <= 0;
          while (beats < 2) begin
            if (avif.rvalid) begin
              beats++;
              if (avif.rdata != 0 || avif.rresp != 2'b10 || avif.rid != 4'h5 || avif.rlast != (beats == 2))
                chv_log::error($sformatf("reset %0d: read beat %0d after reset", where, beats));
            end
            if (beats < 2) @(posedge avif.clk);
          end
          avif.rready <= 0;
        end
      join
      @(posedge env.ctl.clk);
      env.expect_reg(`CHV_REG_JOB_SEED, 32'hffff, where, "JOB_SEED written in the first cycle after reset");
      expect_code_state(2'd0, ERR_NOT_COMMITTED, "code state after reset");

      // the held beats drain as one stray packet once a job waits
      env.load_table(code);
      env.commit(code);
      env.load_priors(0, prior);
      env.load_priors(1, prior);
      if (tail_done) chv_log::error($sformatf("reset %0d: syndrome beats taken with no job waiting", where));
      begin
        bit s[];
        plain_submit(8'h40 + where, exp, s);
        wait (tail_done);
        env.send_syndrome(exp, s);
      end
      env.drain();
      env.expect_reg(`CHV_REG_CNT_STRAY, 32'hffffffff, 1, "held beats counted as one stray packet");
      env.expect_reg(`CHV_REG_CNT_JOBS, 32'hffffffff, 1, "jobs after reset");
    end
    random_jobs(scale(4), 5, 1);
  endtask

  task automatic read_and_write(bit [11:0] raddr, bit [11:0] waddr, bit [31:0] wdata, output bit [31:0] rdata);
    virtual chv_axil_if vif = env.axil.vif;
    env.axil.lock.get();
    @(posedge vif.clk);
    vif.araddr <= raddr;
    vif.arvalid <= 1;
    vif.awaddr <= waddr;
    vif.awvalid <= 1;
    vif.wdata <= wdata;
    vif.wstrb <= 4'hf;
    vif.wvalid <= 1;
    vif.bready <= 1;
    vif.rready <= 1;
    fork
      begin
        do @(posedge vif.clk); while (!vif.arready);
        vif.arvalid <= 0;
      end
      begin
        do @(posedge vif.clk); while (!vif.awready);
        vif.awvalid <= 0;
      end
      begin
        do @(posedge vif.clk); while (!vif.wready);
        vif.wvalid <= 0;
      end
      begin
        do @(posedge vif.clk); while (!vif.rvalid);
        rdata = vif.rdata;
        vif.rready <= 0;
      end
      begin
        do @(posedge vif.clk); while (!vif.bvalid);
        vif.bready <= 0;
      end
    join
    env.axil.lock.put();
  endtask

  task automatic register_map();
    bit [11:0] offsets[$];
    bit [31:0] values[$];
    bit [31:0] masks[$];
    bit [31:0] data;
    bit mapped[int];
    chv_expect exp;

    // reset values
    offsets = '{`CHV_REG_ID, `CHV_REG_BUILD0, `CHV_REG_BUILD1, `CHV_REG_BUILD2, `CHV_REG_CODE_N, `CHV_REG_CODE_M,
                `CHV_REG_CODE_COMMIT, `CHV_REG_CODE_STATUS, `CHV_REG_CODE_ERR_LOC, `CHV_REG_JOB_ITER,
                `CHV_REG_JOB_SEARCH, `CHV_REG_JOB_BUDGET, `CHV_REG_JOB_MISC, `CHV_REG_JOB_SEED, `CHV_REG_JOB_SUBMIT,
                `CHV_REG_ABORT, `CHV_REG_SYND_TIMEOUT, `CHV_REG_STATUS, `CHV_REG_IRQ_STATUS, `CHV_REG_IRQ_ENABLE,
                `CHV_REG_COMPL, `CHV_REG_CNT_JOBS, `CHV_REG_CNT_FAILED, `CHV_REG_CNT_STRAY, `CHV_REG_CNT_REFUSED,
                `CHV_REG_PERF_SWEEPS, `CHV_REG_PERF_CYCLES, `CHV_REG_PERF_SLOTS, `CHV_REG_CNT_CLEAR};
    values = '{`CHV_ID_VALUE, {16'(M_MAX), 16'(N_MAX)}, {4'd0, 4'(SNAPSHOTS), 8'(LANES), 16'(E_MAX)},
               {4'(JOBQ_DEPTH), 4'(HIST), 8'(K_MAX), 16'(W_MAX)}, 0, 0, 0, 32'h00010000, 0, 32'h14, 32'h00080000,
               0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    foreach (offsets[i]) begin
      bit [31:0] mask = offsets[i] == `CHV_REG_BUILD1 ? 32'h0fffffff :
                        offsets[i] == `CHV_REG_COMPL ? 32'h80000000 : 32'hffffffff;
      mapped[offsets[i]] = 1;
      env.expect_reg(offsets[i], mask, values[i], "reset value");
    end

    // unmapped offsets and the ignored address bits
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (mapped.exists(offset)) continue;
      env.reg_read(offset, data, 2'b10);
      if (data != 0) chv_log::error($sformatf("unmapped offset %03h reads %08h", offset, data));
      env.reg_write(offset, 32'hffffffff, 2'b10);
    end
    env.expect_reg(12'h003, 32'hffffffff, `CHV_ID_VALUE, "ID read with address bits 1:0 set");
    env.reg_write(`CHV_REG_JOB_SEED + 2, 32'h1234);
    env.expect_reg(`CHV_REG_JOB_SEED, 32'hffff, 32'h1234, "JOB_SEED written with address bits 1:0 set");

    // read-write fields
    offsets = '{`CHV_REG_CODE_N, `CHV_REG_CODE_M, `CHV_REG_JOB_ITER, `CHV_REG_JOB_SEARCH, `CHV_REG_JOB_BUDGET,
                `CHV_REG_JOB_MISC, `CHV_REG_JOB_SEED, `CHV_REG_SYND_TIMEOUT, `CHV_REG_IRQ_ENABLE};
    masks = '{32'h1fff, 32'h0fff, 32'hffff, 32'h000f1f07, 32'hffff, 32'h0103, 32'hffff, 32'hffffff, 32'h1f};
    for (int pattern = 0; pattern < 3; pattern++) begin
      foreach (offsets[i]) begin
        bit [31:0] written = pattern == 0 ? 32'hffffffff : pattern == 1 ? 32'h55555555 : $urandom;
        env.reg_write(offsets[i], written);
        env.expect_reg(offsets[i], masks[i], written & masks[i], $sformatf("read-write pattern %0d", pattern));
      end
    end
    env.reg_write(`CHV_REG_IRQ_ENABLE, 0);
    env.reg_write(`CHV_REG_SYND_TIMEOUT, 0);

    // read-only registers ignore writes, write-only registers read zero
    offsets = '{`CHV_REG_ID, `CHV_REG_BUILD0, `CHV_REG_BUILD2, `CHV_REG_CODE_STATUS, `CHV_REG_CODE_ERR_LOC,
                `CHV_REG_STATUS, `CHV_REG_CNT_JOBS, `CHV_REG_PERF_SLOTS};
    foreach (offsets[i]) begin
      bit [31:0] previous;
      env.reg_read(offsets[i], previous);
      env.reg_write(offsets[i], ~previous);
      env.expect_reg(offsets[i], 32'hffffffff, previous, "read-only register after a write");
    end
    env.reg_write(`CHV_REG_ABORT, 32'h77);
    env.expect_reg(`CHV_REG_ABORT, 32'hffffffff, 0, "ABORT reads zero");
    env.expect_reg(`CHV_REG_CNT_CLEAR, 32'hffffffff, 0, "CNT_CLEAR reads zero");

    // interrupt bits and completion records
    env.reg_write(`CHV_REG_CODE_N, 0);
    env.reg_write(`CHV_REG_CODE_COMMIT, 1);
    repeat (20) @(posedge env.ctl.clk);
    expect_code_state(2'd3, ERR_DIMS, "commit with N zero");
    env.expect_reg(`CHV_REG_CODE_COMMIT, 32'hffffffff, 0, "CODE_COMMIT reads zero");
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h1f, 32'h02, "commit interrupt bit");
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h02);
    env.commit_error = ERR_DIMS;
    for (int i = 0; i < COMPLQ_DEPTH + 1; i++) begin
      chv_job job = plain_job(8'h01 + i);
      env.submit(job, exp);
      env.drain();
    end
    env.expect_reg(`CHV_REG_JOB_SUBMIT, 32'hffffffff, 0, "JOB_SUBMIT reads zero");
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h1f, 32'h15, "done, error and overflow bits");
    env.expect_reg(`CHV_REG_CNT_JOBS, 32'hffffffff, COMPLQ_DEPTH + 1, "CNT_JOBS");
    env.expect_reg(`CHV_REG_CNT_FAILED, 32'hffffffff, COMPLQ_DEPTH + 1, "CNT_FAILED");
    for (int i = 0; i < COMPLQ_DEPTH; i++)
      env.expect_reg(`CHV_REG_COMPL, 32'hffffffff, {1'b1, 7'd0, ERR_DIMS, 4'd0, 4'(ST_REJECTED), 8'(1 + i)},
                     $sformatf("completion record %0d", i));
    env.reg_read(`CHV_REG_COMPL, data);
    chv_log::info($sformatf("empty COMPL reads %08h", data));
    if (data[31]) chv_log::error($sformatf("COMPL valid after every record was read: %08h", data));

    // write one to clear, the interrupt and its enable
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h01);
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h1f, 32'h14, "done bit cleared alone");
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h00);
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h1f, 32'h14, "a write of zero clears nothing");
    if (env.ctl.irq) chv_log::error("irq high with every interrupt disabled");
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h08);
    repeat (3) @(posedge env.ctl.clk);
    if (env.ctl.irq) chv_log::error("irq high with only an idle bit enabled");
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h10);
    repeat (3) @(posedge env.ctl.clk);
    if (!env.ctl.irq) chv_log::error("irq low with the overflow bit set and enabled");
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h10);
    repeat (3) @(posedge env.ctl.clk);
    if (env.ctl.irq) chv_log::error("irq high after the enabled bit was cleared");
    env.reg_write(`CHV_REG_IRQ_ENABLE, 0);

    // read and write in one cycle
    read_and_write(`CHV_REG_CNT_JOBS, `CHV_REG_CNT_CLEAR, 1, data);
    if (data != COMPLQ_DEPTH + 1) chv_log::error($sformatf("CNT_JOBS read with a CNT_CLEAR write gave %0d", data));
    for (int offset = `CHV_REG_CNT_JOBS; offset <= `CHV_REG_PERF_SLOTS; offset += 4)
      env.expect_reg(offset, 32'hffffffff, 0, "counter after CNT_CLEAR");
    read_and_write(`CHV_REG_IRQ_STATUS, `CHV_REG_IRQ_STATUS, 32'h1f, data);
    if (data[4:0] != 5'h04) chv_log::error($sformatf("IRQ_STATUS read with a clearing write gave %02h", data[4:0]));
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h1f, 0, "IRQ_STATUS after the clearing write");
  endtask
endclass
