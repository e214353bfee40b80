class win_tests;
  win_env env;
  virtual win_ctl_if ctl;
  int streams;
  bit noise_on;

  function new(win_env env, virtual win_ctl_if ctl);
    this.env = env;
    this.ctl = ctl;
  endfunction

  function win_stream make(bit clean = 0);
    win_stream s = new();
    int ok;
    if (clean)
      ok = s.randomize() with {
        bad_pct == 0;
        w * (n + m) + m + pad <= VARS_MAX;
        m <= 200;
        n <= 300;
      };
    else ok = s.randomize() with { w * (n + m) + m + pad <= 2 * VARS_MAX; };
    if (!ok) win_log::error("stream randomize failed");
    return s;
  endfunction

  task automatic run(win_stream s, bit truth = 0, int timeout = 0);
    env.configure(s, 32'h100 * $urandom_range(0, 15), timeout);
    env.start_stream();
    env.queue_rounds(s);
    env.wait_end();
    env.check_registers();
    if (truth) env.check_truth(s);
    streams++;
  endtask

  task automatic enable_irq();
    env.write_reg(REG_IRQ_ENABLE, $urandom);
  endtask

  // true corrections on clean streams, the frame against the injected errors
  task automatic smoke();
    win_stream s = make(1);
    enable_irq();
    run(s, 1);
  endtask

  task automatic truth(int count);
    enable_irq();
    for (int k = 0; k < count; k++) begin
      win_stream s = make(1);
      if (!s.randomize() with { bad_pct == 0; no_errors == 0; data_pm inside {[10:40]}; m <= 200; n <= 300;
                                 w * (n + m) + m + pad <= VARS_MAX; })
        win_log::error("stream randomize failed");
      env.knobs.synd_ready_pct = win_knobs::pick(30, 100);
      env.knobs.commit_ready_pct = win_knobs::pick(30, 100);
      env.knobs.dec_ready_pct = win_knobs::pick(30, 100);
      run(s, 1);
    end
  endtask

  // every answer the decoder side can give, with backpressure everywhere
  task automatic random_streams(int count);
    env.responder.random_modes = 1;
    foreach (env.responder.mode_weights[k]) env.responder.mode_weights[k] = 1;
    env.responder.mode_weights[MODE_TRUE] = 8;
    env.responder.mode_weights[MODE_RANDOM] = 4;
    env.responder.mode_weights[MODE_NONE] = 0;
    noise_on = 1;
    fork
      host_noise();
    join_none
    for (int k = 0; k < count; k++) begin
      win_stream s = make();
      enable_irq();
      env.knobs.synd_ready_pct = win_knobs::pick(30, 100);
      env.knobs.commit_ready_pct = win_knobs::pick(30, 100);
      env.knobs.dec_ready_pct = win_knobs::pick(30, 100);
      env.knobs.res_gap_pct = win_knobs::pick(0, 40);
      env.knobs.beat_gap_pct = win_knobs::pick(0, 40);
      env.knobs.round_gap = win_knobs::pick(0, 20);
      env.knobs.res_delay = 30;
      if ($urandom % 4 == 0) begin
        // a slow decoder side and no gaps between rounds, so that the ring fills
        env.knobs.synd_ready_pct = win_knobs::pick(5, 20);
        env.knobs.commit_ready_pct = win_knobs::pick(5, 20);
        env.knobs.res_delay = 300;
        env.knobs.round_gap = 0;
        env.knobs.beat_gap_pct = 0;
      end
      if ($urandom % 6 == 0) begin
        // a reset in mid-stream
        env.configure(s, 32'h100 * $urandom_range(0, 15));
        env.start_stream();
        env.queue_rounds(s);
        env.wait_cycles(win_knobs::pick(1, 40 * s.rounds * s.round_beats() + 200));
        noise_on = 0;
        reset_now(win_knobs::pick(1, 4));
        noise_on = 1;
        streams++;
      end else if ($urandom % 4 == 0) begin
        // a stop at a random point of the stream
        env.configure(s, 32'h100 * $urandom_range(0, 15));
        env.start_stream();
        env.queue_rounds(s);
        env.wait_cycles(win_knobs::pick(1, 40 * s.rounds * s.round_beats() + 200));
        env.write_reg(REG_STOP, $urandom, 0);
        env.wait_end();
        env.check_registers();
        streams++;
      end else run(s, 0);
      if ($urandom % 4 == 0) env.write_reg(REG_CNT_CLEAR, 1);
      if ($urandom % 3 == 0) env.write_reg(REG_IRQ_STATUS, $urandom);
    end
    env.responder.random_modes = 0;
    env.knobs.res_delay = 30;
    noise_on = 0;
  endtask

  // interrupt clears and register reads among the traffic
  task automatic host_noise();
    bit [14:0] regs[$] = '{REG_STATUS, REG_IRQ_STATUS, REG_ROUNDS_IN, REG_ROUNDS_DONE, REG_CNT_WINDOWS,
                           REG_CNT_STALE, REG_START_ERROR, REG_CFG_WINDOW, FRAME_BASE};
    bit [31:0] value;
    while (1) begin
      env.wait_cycles(win_knobs::pick(20, 400));
      if (!noise_on) continue;
      if ($urandom % 3 == 0) env.write_reg(REG_IRQ_STATUS, $urandom);
      else env.read_reg(regs[$urandom % regs.size()], value);
    end
  endtask

  // window 0 rejected at submit: its packet stays presented, with the ring full and the intake
  // stalled, then more windows, a stop and a start
  task automatic wm1();
    win_stream s = make(1);
    int strays;
    if (!s.randomize() with { bad_pct == 0; w == 2; c == 1; m <= 100; n <= 40; rounds == 120; ref_mode == 0; })
      win_log::error("stream randomize failed");
    env.responder.modes = '{MODE_REJECTED, MODE_TRUE, MODE_TRUE, MODE_REJECTED, MODE_TRUE};
    env.configure(s);
    env.start_stream();
    env.knobs.commit_hold = 1;
    env.queue_rounds(s, 0, 100, 0, 0);
    env.wait_cycles(4000);
    if (env.sb.model.slots_used() < SLOTS) win_log::error($sformatf("ring not full, %0d slots used", env.sb.model.slots_used()));
    env.knobs.commit_hold = 0;
    env.wait_cycles(2000);
    strays = env.responder.strays;
    env.write_reg(REG_STOP, 1);
    env.wait_end();
    env.check_registers();
    if (env.responder.strays == 0) win_log::error("the rejected window's packet was never drained at the decoder");
    env.responder.modes = '{MODE_REJECTED};
    run(s, 0);
    win_log::info($sformatf("%0d packets drained as stray at the decoder", env.responder.strays));
  endtask

  // failed windows with a known data error in their rounds, then true corrections
  task automatic wm2();
    win_mode fails[$] = '{MODE_NONE, MODE_REJECTED_LATE, MODE_NO_CORR, MODE_SHORT, MODE_SUBMIT_ERROR, MODE_LATE,
                          MODE_LONG, MODE_BAD_STATUS, MODE_TLAST0};
    foreach (fails[k]) begin
      win_stream s = make(1);
      if (!s.randomize() with { bad_pct == 0; w == 3; c == 1; m <= 64; n <= 40; rounds == 8; ref_mode == 0;
                                 no_errors == 1; })
        win_log::error("stream randomize failed");
      s.data_err[1][win_knobs::pick(0, s.n - 1)] = 1'b1;
      rebuild_raw(s);
      env.responder.modes = '{MODE_TRUE, fails[k]};
      run(s, 1, 2);
      if (env.sb.model.causes[CAUSE_NONE] == 0) win_log::error("no window corrected");
    end
  endtask

  function void rebuild_raw(win_stream s);
    bit [N_FRAME_MAX-1:0] cumulative = 0;
    for (int t = 0; t < s.rounds; t++) begin
      bit [M_ROUND_MAX-1:0] syndrome = 0;
      cumulative ^= s.data_err[t];
      for (int q = 0; q < s.n; q++)
        if (cumulative[q]) for (int k = 0; k < s.checks_of[q].size(); k++) syndrome[s.checks_of[q][k]] ^= 1'b1;
      s.raw[t] = syndrome ^ s.meas_err[t];
      s.truth_before[t+1] = s.truth_before[t] ^ (s.ref_mode && t == 0 ? '0 : s.data_err[t]);
    end
  endfunction

  // a measurement error at the first round and at a commit boundary, in both reference modes
  task automatic wm3();
    for (int mode = 0; mode < 2; mode++) begin
      win_stream s = make(1);
      if (!s.randomize() with { bad_pct == 0; w == 4; c == 2; m <= 40; n <= 30; rounds == 13; ref_mode == mode;
                                 no_errors == 1; })
        win_log::error("stream randomize failed");
      s.meas_err[0][win_knobs::pick(0, s.m - 1)] = 1'b1;
      s.meas_err[s.ref_mode + 1][win_knobs::pick(0, s.m - 1)] = 1'b1;
      s.meas_err[s.ref_mode + 3][win_knobs::pick(0, s.m - 1)] = 1'b1;
      s.data_err[s.ref_mode + 2][win_knobs::pick(0, s.n - 1)] = 1'b1;
      rebuild_raw(s);
      run(s, 1);
    end
  endtask

  // resets in mid-packet and mid-result, then new streams; a decoder that never answers
  task automatic wm4();
    win_stream s = make(1);
    for (int k = 0; k < 3; k++) begin
      s = make(1);
      env.configure(s);
      env.start_stream();
      env.queue_rounds(s);
      env.knobs.res_gap_pct = 60;
      wait_for(k == 0 ? 1 : k == 1 ? 2 : 3);
      reset_now();
      env.knobs.res_gap_pct = 10;
      run(make(1), 1);
    end
    // no answer at all: windows time out with rounds still arriving, then a stop with a job outstanding
    s = make(1);
    if (!s.randomize() with { bad_pct == 0; w inside {[2:4]}; m <= 100; n <= 64; rounds inside {[40:80]};
                               w * (n + m) + m + pad <= VARS_MAX; })
      win_log::error("stream randomize failed");
    env.responder.default_mode = MODE_NONE;
    env.configure(s, 32'h200, 1);
    env.start_stream();
    env.queue_rounds(s, 0, s.rounds - 1, -1, 0);
    for (int guard = 0; guard < 400000 && !(env.sb.model.cnt_timeouts >= 2 && env.sb.model.phase == env.sb.model.PH_JOB);
         guard++)
      @(posedge ctl.clk);
    if (env.sb.model.cnt_timeouts < 2) win_log::error("no timeouts before the stop");
    env.write_reg(REG_STOP, 1);
    env.wait_end();
    env.check_registers();
    env.responder.default_mode = MODE_TRUE;
    run(make(1), 1);
  endtask

  // 1 a syndrome packet in flight, 2 a result packet in flight, 3 a round packet in flight
  task automatic wait_for(int what);
    for (int k = 0; k < 200000; k++) begin
      @(posedge ctl.clk);
      if (what == 1 && env.sb.synd_index > 0) return;
      if (what == 2 && env.sb.model.res_open && env.sb.model.res_beats > 0) return;
      if (what == 3 && env.sb.model.round_open && env.sb.model.round_beat_count > 0) return;
    end
    win_log::info($sformatf("point %0d not reached before the reset", what));
  endtask

  task automatic reset_now(int cycles = 3);
    env.source.flush();
    ctl.rst_n <= 0;
    repeat (cycles) @(posedge ctl.clk);
    env.idle();
    env.responder.reset();
    env.source.sent = env.source.queued;
    ctl.rst_n <= 1;
    first_cycle_access();
  endtask

  // a write and a read offered in the first cycle after reset
  task automatic first_cycle_access();
    bit [31:0] value;
    fork
      env.write_reg(REG_IRQ_ENABLE, 8'h5a, 0);
      env.read_reg(REG_ID, value, 0);
    join
    env.wait_cycles(4);
  endtask

  // m just above a multiple of 64 at the build's limits, every window against the bound
  task automatic wm5();
    int sizes[$] = '{65, 129, M_ROUND_MAX - 63};
    sizes.push_back(M_ROUND_MAX);
    sizes.push_back(M_ROUND_MAX - 63);
    foreach (sizes[k]) begin
      win_stream s = new();
      int m_value = sizes[k];
      // the last stream also has the largest frame, and so the most window variables
      bit full = k == sizes.size() - 1;
      if (!s.randomize() with { m == m_value; w * m <= CHECKS_MAX; bad_pct == 0; rounds inside {[8:24]};
                                 full -> n == N_FRAME_MAX; !full -> n <= 300; })
        win_log::error("stream randomize failed");
      if (full) win_log::info($sformatf("m %0d, n %0d, W %0d, N %0d", s.m, s.n, s.w, s.vars));
      env.knobs.synd_ready_pct = 100;
      env.knobs.commit_ready_pct = 100;
      run(s, 0);
    end
    if (env.sb.bound_checked != env.sb.model.windows_done)
      win_log::error($sformatf("%0d of %0d windows checked against the cycle bound", env.sb.bound_checked,
                               env.sb.model.windows_done));
  endtask

  // bad rounds at every place in the window
  task automatic bad_rounds();
    for (int k = 0; k < 6; k++) begin
      win_stream s = new();
      if (!s.randomize() with { m inside {[65:200]}; w inside {[2:4]}; rounds inside {[10:20]}; n <= 64; bad_pct == 0; })
        win_log::error("stream randomize failed");
      case (k)
        0: s.shape[0] = 1;
        1: s.shape[s.c] = 2;
        2: s.shape[s.c - 1] = 1;
        3: begin
          s.shape[3] = 1;
          s.shape[4] = 2;
        end
        4: s.shape[s.rounds - 1] = 1;
        default: s.shape[s.rounds - 1] = 2;
      endcase
      run(s, 0);
    end
    if (env.sb.model.cnt_bad == 0 && env.sb.model.windows_done == 0) win_log::error("no bad round seen");
  endtask

  // final windows with fewer rounds left than C and than W
  task automatic final_window();
    for (int k = 0; k < 6; k++) begin
      win_stream s = make(1);
      if (!s.randomize() with { bad_pct == 0; w inside {[3:W_MAX]}; c inside {[2:w]}; k % 2 == 0 -> c == w;
                                 m <= 100; n <= 64; rounds inside {[1:40]}; w * (n + m) + m + pad <= VARS_MAX; })
        win_log::error("stream randomize failed");
      run(s, 1);
    end
    win_log::info($sformatf("final windows: %0d with C' at least C and W, %0d below C only, %0d below W only, %0d below both",
                            env.sb.final_short[0], env.sb.final_short[1], env.sb.final_short[2], env.sb.final_short[3]));
    if (env.sb.final_short[3] == 0) win_log::error("no final window with fewer rounds than C and W");
    begin
      win_stream s = make(1);
      if (!s.randomize() with { bad_pct == 0; rounds == 1; ref_mode == 1; m <= 64; n <= 64;
                                 w * (n + m) + m + pad <= VARS_MAX; })
        win_log::error("stream randomize failed");
      run(s, 0);
    end
  endtask

  // rounds before the start and after the last round are drained
  task automatic rounds_outside();
    win_stream s = make(1);
    env.configure(s);
    env.queue_rounds(s, 0, 2);
    env.wait_cycles(300);
    env.start_stream();
    env.queue_rounds(s);
    env.queue_rounds(s, 0, 3);
    env.wait_end();
    env.check_registers();
    if (env.sb.model.cnt_dropped == 0) win_log::error("no round dropped");
  endtask

  // every start code in turn
  task automatic start_refused();
    win_stream s = make(1);
    bit [31:0] value;
    enable_irq();
    env.write_reg(REG_START, 1);
    env.wait_cycles(VARS_MAX / 2 + 12);
    env.read_reg(REG_START_ERROR, value);
    env.configure(s);
    // each code twice, so that a range fault is tried both at zero and above its limit
    for (int step = 2 * ERR_M_RANGE; step <= 2 * ERR_MAP_INDEX + 1; step++) begin
      int code = step / 2;
      bit form = step % 2;
      bit [31:0] cfg_window;
      int entry = win_knobs::pick(0, s.vars - 1);
      s.settings(cfg_window);
      case (code)
        ERR_M_RANGE: env.write_reg(REG_CFG_M, form ? 0 : win_knobs::pick(M_ROUND_MAX + 1, 2047));
        ERR_N_RANGE: env.write_reg(REG_CFG_N, form ? 0 : win_knobs::pick(N_FRAME_MAX + 1, 4095));
        ERR_W_RANGE: env.write_reg(REG_CFG_WINDOW, form ? 0 : W_MAX + 1 + ($urandom % (31 - W_MAX)));
        ERR_C_RANGE: env.write_reg(REG_CFG_WINDOW, {cfg_window[31:13], form ? 5'd0 : 5'(s.w + 1), cfg_window[7:0]});
        ERR_CHECKS_RANGE: begin
          env.write_reg(REG_CFG_M, M_ROUND_MAX);
          env.write_reg(REG_CFG_WINDOW, {19'd0, 5'd1, 3'd0, 5'(W_MAX)});
        end
        ERR_VARS_RANGE: env.write_reg(REG_CFG_VARS, form ? 0 : win_knobs::pick(VARS_MAX + 1, 8191));
        ERR_TIMEOUT_ZERO: env.write_reg(REG_RESULT_TIMEOUT, 0);
        ERR_MAP_NOT_LOADED: begin
          reset_now();
          env.configure(s, 32'h100, 0, 0);
        end
        ERR_MAP_KIND: env.write_reg(MAP_BASE + 15'(4 * entry), 32'h3 | $urandom & 32'hfffffffc);
        ERR_MAP_ROUND: begin
          // the round field has four bits, so with W = 16 the fault needs a smaller W
          int w_now = s.w == 16 ? 15 : s.w;
          if (s.w == 16) env.write_reg(REG_CFG_WINDOW, {19'd0, 5'(s.c > 15 ? 15 : s.c), 3'd0, 5'd15});
          env.write_reg(MAP_BASE + 15'(4 * entry), map_entry(1 + $urandom % 2, w_now + $urandom % (16 - w_now), 0));
        end
        default: env.write_reg(MAP_BASE + 15'(4 * entry), $urandom % 2 ?
                               map_entry(KIND_DATA, 0, win_knobs::pick(s.n, 4095)) :
                               map_entry(KIND_MEAS, 0, win_knobs::pick(s.m, 4095)));
      endcase
      env.write_reg(REG_START, 1);
      env.wait_cycles(VARS_MAX / 2 + 12);
      env.read_reg(REG_START_ERROR, value);
      if (value[7:0] != code) win_log::error($sformatf("START_ERROR %h, expected code %h", value, code));
      env.read_reg(REG_IRQ_STATUS, value);
      env.read_reg(REG_STATUS, value);
      env.configure(s);
    end
    run(s, 1);
    // a second start while running, and a stop while checking
    env.configure(s);
    env.start_stream(0);
    env.wait_cycles(3);
    env.write_reg(REG_STOP, 1);
    env.wait_cycles(VARS_MAX / 2 + 12);
    env.write_reg(REG_START, 1);
    env.read_reg(REG_START_ERROR, value);
    env.queue_rounds(s);
    env.wait_end();
    env.check_registers();
  endtask

  task automatic all_zero();
    win_stream s = make(1);
    if (!s.randomize() with { no_errors == 1; bad_pct == 0; m <= 300; w * (n + m) + m + pad <= VARS_MAX; })
      win_log::error("stream randomize failed");
    run(s, 1);
    if (env.sb.model.frame != 0) win_log::error("frame not zero after an all-zero stream");
  endtask

  // a stop in each phase of a window
  task automatic stop_phases();
    for (int point = 0; point < 7; point++) begin
      win_stream s = make(1);
      if (!s.randomize() with { bad_pct == 0; m <= 100; n <= 64; rounds inside {[20:40]}; w inside {[2:4]};
                                 w * (n + m) + m + pad <= VARS_MAX; })
        win_log::error("stream randomize failed");
      env.responder.default_mode = point == 2 || point == 6 ? MODE_NONE : MODE_TRUE;
      env.knobs.res_delay = point == 2 ? 30 : 200;
      env.knobs.dec_b_delay = point == 1 || point == 6 ? 40 : 3;
      env.knobs.dec_b_min = point == 1 || point == 6 ? 30 : 0;
      env.knobs.res_gap_pct = point == 3 ? 85 : 10;
      env.configure(s, 32'h300, point == 2 || point == 6 ? 1 : 0);
      env.start_stream();
      // too few rounds for a window, so the stop finds the stream waiting for rounds
      if (point == 0) env.queue_rounds(s, 0, s.w - 2 + s.ref_mode, -1, 0);
      else env.queue_rounds(s);
      stop_at(point, s.w - 1 + s.ref_mode);
      env.wait_end();
      env.check_registers();
      env.responder.default_mode = MODE_TRUE;
      env.knobs.res_delay = 30;
      env.knobs.dec_b_delay = 3;
      env.knobs.dec_b_min = 0;
    end
    run(make(1), 1);
    win_log::info($sformatf("stops while waiting for rounds %0d, submit %0d, job %0d, result %0d, timeout abort %0d, commit %0d",
                            env.sb.stop_phases[0], env.sb.stop_phases[1], env.sb.stop_phases[2], env.sb.stop_phases[3],
                            env.sb.stop_phases[4], env.sb.stop_phases[7]));
    for (int phase = 0; phase < 8; phase++)
      if (phase != 5 && phase != 6 && env.sb.stop_phases[phase] == 0)
        win_log::error($sformatf("no stop in phase %0d", phase));
  endtask

  // 0 waiting for rounds, 1 submit in flight, 2 job outstanding, 3 result being taken,
  // 4 commit being sent, 5 a result waiting to be sent, 6 a timeout's abort in flight
  task automatic stop_at(int point, int s_rounds = 0);
    win_model model = env.sb.model;
    for (int k = 0; k < 400000; k++) begin
      bit hit;
      @(posedge ctl.clk);
      case (point)
        0: hit = model.phase == model.PH_WAIT && model.rounds_in == s_rounds;
        1: hit = model.phase == model.PH_SUBMIT && env.sb.dec_open;
        2: hit = model.phase == model.PH_JOB;
        3: hit = model.phase == model.PH_RESULT;
        4: begin
          hit = model.phase == model.PH_COMMIT;
          if (hit) env.knobs.commit_hold = 1;
        end
        5: hit = model.phase == model.PH_JOB && env.responder.results.size() > 0;
        default: hit = model.phase == model.PH_TIMEOUT && env.sb.dec_open;
      endcase
      if (hit) break;
    end
    // the commit sink holds the packet until the stop has taken effect
    env.write_reg(REG_STOP, 1, 0);
    env.knobs.commit_hold = 0;
    env.knobs.res_gap_pct = 10;
  endtask

  // stops around the end of a stream: 0 while the final window's commit packet is held, 1 in the cycle
  // after the TLAST of a reference round that is the stream's only round, 2 while the empty end packet
  // of such a stream is held
  task automatic stop_final();
    for (int point = 0; point < 3; point++) begin
      win_stream s = make(1);
      win_model model = env.sb.model;
      if (point == 0) begin
        if (!s.randomize() with { bad_pct == 0; m <= 100; n <= 64; w inside {[2:4]}; rounds == w; ref_mode == 0;
                                   w * (n + m) + m + pad <= VARS_MAX; })
          win_log::error("stream randomize failed");
      end else if (!s.randomize() with { bad_pct == 0; m <= 100; n <= 64; rounds == 1; ref_mode == 1;
                                          w * (n + m) + m + pad <= VARS_MAX; })
        win_log::error("stream randomize failed");
      env.configure(s);
      env.start_stream();
      if (point != 1) env.knobs.commit_hold = 1;
      env.queue_rounds(s, 0, s.rounds - 1, 0);
      if (point == 1) begin
        for (int guard = 0; guard < 100000 && model.rounds_in == 0; guard++) @(posedge ctl.clk);
        env.write_reg(REG_STOP, 1, 0);
      end else begin
        for (int guard = 0; guard < 100000 && !(model.phase == model.PH_COMMIT && env.sb.synd_index == 0 &&
                                              model.commits.size() > 0); guard++)
          @(posedge ctl.clk);
        env.wait_cycles(5);
        env.write_reg(REG_STOP, 1, 0);
        env.knobs.commit_hold = 0;
      end
      env.wait_end(100000);
      env.check_registers();
    end
  endtask

  // a stop and a result header in the same cycle, with the header released at a sweep of offsets
  // from the STOP write until a header was accepted in the stop's own cycle
  task automatic stop_result();
    for (int k = 0; k < 40 && (k < 6 || env.sb.offsets_seen[1] == 0); k++) begin
      win_stream s = make(1);
      win_model model = env.sb.model;
      if (!s.randomize() with { bad_pct == 0; m <= 64; n <= 64; rounds inside {[20:40]}; w <= 3;
                                 w * (n + m) + m + pad <= VARS_MAX; })
        win_log::error("stream randomize failed");
      env.knobs.res_delay = 0;
      env.knobs.res_gap_pct = 0;
      env.knobs.dec_b_delay = 0;
      env.responder.silent = 1;
      env.configure(s);
      env.start_stream();
      env.queue_rounds(s);
      for (int guard = 0; guard < 200000 && !(model.phase == model.PH_JOB && env.responder.results.size() > 0); guard++)
        @(posedge ctl.clk);
      fork
        env.write_reg(REG_STOP, 1, 0);
        begin
          repeat (k % 5) @(posedge ctl.clk);
          env.responder.silent = 0;
        end
      join
      env.wait_end();
      env.check_registers();
      env.knobs.res_delay = 30;
      env.knobs.res_gap_pct = 10;
      env.knobs.dec_b_delay = 3;
    end
    if (env.sb.offsets_seen[1] == 0) win_log::error("no result header in the cycle of a stop");
    win_log::info($sformatf("result headers one cycle before, in and after the stop's cycle: %0d %0d %0d",
                            env.sb.offsets_seen[0], env.sb.offsets_seen[1], env.sb.offsets_seen[2]));
  endtask

  // a rejected job's result that comes before its submit's response is stale, so the job stays
  // outstanding: the first time until its timeout, the second time until a stop, whose abort then
  // waits the full time for a result
  task automatic early_result();
    for (int k = 0; k < 2; k++) begin
      win_stream s = make(1);
      win_model model = env.sb.model;
      int stale = model.stale_seen;
      int timeouts = model.causes[CAUSE_TIMEOUT];
      if (!s.randomize() with { bad_pct == 0; m <= 64; n <= 64; rounds inside {[20:40]}; w inside {[2:4]};
                                 w * (n + m) + m + pad <= VARS_MAX; })
        win_log::error("stream randomize failed");
      env.knobs.res_delay = 0;
      env.knobs.early_results = 1;
      env.knobs.dec_b_min = 10;
      env.knobs.dec_b_delay = 12;
      env.responder.modes = '{MODE_REJECTED};
      env.configure(s, 32'h500, 1);
      env.start_stream();
      env.queue_rounds(s);
      for (int guard = 0; guard < 200000 && model.phase != model.PH_JOB; guard++) @(posedge ctl.clk);
      env.knobs.dec_b_min = 0;
      env.knobs.dec_b_delay = 3;
      env.knobs.res_delay = 30;
      env.knobs.early_results = 0;
      if (model.stale_seen == stale) win_log::error("the result did not come before the submit's response");
      if (k == 1) begin
        env.wait_cycles(50);
        env.write_reg(REG_STOP, 1, 0);
      end
      env.wait_end();
      env.check_registers();
      if (k == 0 && model.causes[CAUSE_TIMEOUT] == timeouts) win_log::error("the window did not time out");
    end
    run(make(1), 1);
  endtask

  // settings and map writes while running are refused
  task automatic writes_running();
    win_stream s = make(1);
    env.configure(s);
    env.start_stream();
    env.queue_rounds(s);
    for (int k = 0; k < 20; k++) begin
      bit [14:0] addr = k % 4 == 3 ? MAP_BASE + 15'(4 * win_knobs::pick(0, VARS_MAX - 1)) :
          REG_CFG_M + 15'(4 * win_knobs::pick(0, 6));
      env.wait_cycles(win_knobs::pick(0, 50));
      env.write_reg(addr, $urandom);
    end
    env.wait_end();
    env.check_registers();
    env.check_truth(s);
  endtask

  // the register map: reads and writes of every offset kind, unmapped ones, and the windows' ends
  task automatic registers();
    bit [31:0] value;
    bit [14:0] offsets[$] = '{15'h06C, 15'h3FC, FRAME_BASE + 15'(4 * FRAME_WORDS), 15'h3FFC,
                              15'(int'(MAP_BASE) + 4 * VARS_MAX - 4), REG_ID + 15'h1, REG_CFG_M + 15'h3};
    win_stream s = make(1);
    if (int'(MAP_BASE) + 4 * VARS_MAX < 32768) offsets.push_back(15'(int'(MAP_BASE) + 4 * VARS_MAX));
    enable_irq();
    for (int k = 0; k < 40; k++) offsets.push_back(15'($urandom));
    foreach (offsets[k]) begin
      env.read_reg(offsets[k], value);
      if (offsets[k] < MAP_BASE && !(offsets[k] >= REG_START && offsets[k] <= REG_CNT_CLEAR && offsets[k] != REG_START_ERROR))
        env.write_reg(offsets[k], $urandom);
    end
    // a read and a write waiting together: the read is performed first and sees the old value
    for (int k = 0; k < 4; k++) begin
      bit [31:0] old_value, seen;
      bit [31:0] data = $urandom;
      env.read_reg(REG_IRQ_ENABLE, old_value);
      env.axil.write_and_read(REG_IRQ_ENABLE, data, REG_IRQ_ENABLE, seen);
      if (seen != old_value)
        win_log::error($sformatf("IRQ_ENABLE read beside a write: %h, expected the old value %h", seen, old_value));
      env.axil.write_and_read(REG_CFG_VARS, data, REG_CFG_VARS, seen);
    end
    env.write_reg(REG_ID, 0);
    env.write_reg(REG_STATUS, $urandom);
    env.write_reg(REG_CNT_ROUNDS, $urandom);
    env.write_reg(FRAME_BASE, $urandom);
    env.check_registers();
    run(s, 1);
    env.check_registers();
  endtask

  // resets alone and in mid-traffic, each followed by an access in its first cycle
  task automatic resets();
    bit [31:0] value;
    reset_now(1);
    reset_now(5);
    for (int k = 0; k < 4; k++) begin
      win_stream s = make(1);
      env.configure(s);
      env.start_stream();
      env.queue_rounds(s);
      env.wait_cycles(win_knobs::pick(10, 3000));
      reset_now(win_knobs::pick(1, 4));
      env.read_reg(REG_STATUS, value);
      // the map keeps its contents over a reset once any entry has been written again
      if (k == 3) begin
        env.configure(s, 32'h100, 0, 0);
        env.write_reg(MAP_BASE, s.map[0]);
        env.start_stream();
        env.queue_rounds(s);
        env.wait_end();
        env.check_registers();
        env.check_truth(s);
      end
    end
    run(make(1), 1);
  endtask

  // a STOP performed in each cycle from four before to two after a change of state: the last beat of
  // a final window's commit packet held by the sink (0), the same for the empty end of a
  // reference-only stream (1), and the end of the start check (2). A stop takes effect only when
  // the state is running both in the write's cycle and in the next
  task automatic stop_at_final();
    string names[3] = '{"final window", "empty end", "start check"};
    int seen[3][7];
    enable_irq();
    for (int kind = 0; kind < 2; kind++)
      for (int offset = -4; offset <= 2; offset++) stop_at_held_end(kind, offset, seen[kind]);
    begin
      win_stream s = make(1);
      int lead;
      if (!s.randomize() with { bad_pct == 0; m <= 64; n <= 64; w inside {[4:W_MAX]}; c inside {[1:w]};
                                 rounds inside {[w + ref_mode:2 * w + ref_mode]}; w * (n + m) + m + pad >= 60;
                                 w * (n + m) + m + pad <= VARS_MAX; })
        win_log::error("stream randomize failed");
      check_lead(s, lead);
      for (int offset = -4; offset <= 2; offset++) stop_at_check_end(s, lead, offset, seen[2]);
    end
    for (int kind = 0; kind < 3; kind++)
      for (int k = 0; k < 7; k++)
        if (seen[kind][k] == 0) win_log::error($sformatf("%s: no STOP performed at offset %0d", names[kind], k - 4));
  endtask

  // the sink holds the final packet's last beat and takes it in cycle R; the STOP is aimed at R + offset
  task automatic stop_at_held_end(int kind, int offset, ref int seen[7]);
    win_stream s = make(1);
    int stops = env.sb.stop_packets_seen;
    int finals = env.sb.final_packets_seen;
    int release_cycle;
    int done;
    bit stopped;
    bit [1:0] resp;
    if (kind == 0) begin
      if (!s.randomize() with { bad_pct == 0; m <= 100; n <= 64; w inside {[2:W_MAX]}; c inside {[1:w]};
                                 rounds inside {[1 + ref_mode:w + ref_mode]}; w * (n + m) + m + pad <= VARS_MAX; })
        win_log::error("stream randomize failed");
    end else if (!s.randomize() with { bad_pct == 0; m <= 100; n <= 64; rounds == 1; ref_mode == 1;
                                        w * (n + m) + m + pad <= VARS_MAX; })
      win_log::error("stream randomize failed");
    env.configure(s);
    env.start_stream();
    env.knobs.commit_ready_pct = 100;
    env.knobs.commit_step = 1;
    env.queue_rounds(s, 0, s.rounds - 1, 0);
    for (int guard = 0; guard < 100000 && !env.commit_sink.holding; guard++) @(posedge ctl.clk);
    if (!env.commit_sink.holding) win_log::error("the final commit packet's last beat was never held");
    release_cycle = ctl.cycle + 8;
    env.knobs.commit_open_at = release_cycle;
    // a write presented in cycle x is taken in x and performed in x + 1
    while (ctl.cycle < release_cycle + offset - 2) @(posedge ctl.clk);
    env.axil.write(REG_STOP, $urandom, resp, 0);
    env.wait_end(100000);
    env.knobs.commit_step = 0;
    env.knobs.commit_open_at = -1;
    env.knobs.commit_ready_pct = 80;
    stopped = env.sb.stop_packets_seen != stops;
    done = env.sb.performed[REG_STOP] - env.sb.final_end;
    finish_stop_run(kind, offset, done, resp, stopped, done <= -1, env.sb.final_packets_seen - finals, seen);
    streams++;
  endtask

  // cycles from the START's performing to the first running cycle, from a stream whose first round
  // waits through the check
  task automatic check_lead(win_stream s, output int lead);
    int offered, taken;
    env.configure(s);
    watch_first_round(offered, taken);
    lead = taken - env.sb.performed[REG_START];
    win_log::info($sformatf("start check: first round offered in cycle %0d, taken in %0d, START performed in %0d",
                            offered, taken, env.sb.performed[REG_START]));
    env.wait_end();
    env.check_registers();
    streams++;
  endtask

  bit [1:0] stop_resp;

  // START, rounds queued at once, and the cycles of the first round's first beat offered and taken
  task automatic watch_first_round(output int offered, output int taken, input int stop_lead = -1000);
    virtual win_stream_if rounds = env.source.vif;
    int target = -1;
    bit issued;
    offered = -1;
    taken = -1;
    env.write_reg(REG_START, $urandom, 0);
    env.responder.new_stream(env.stream);
    env.queue_rounds(env.stream, 0, env.stream.rounds - 1, 0);
    // the START's performing is known to the scoreboard from the cycle after its response
    for (int guard = 0; guard < 10000 && (taken < 0 || target >= 0 && !issued); guard++) begin
      @(posedge ctl.clk);
      if (rounds.tvalid && offered < 0) offered = ctl.cycle;
      if (rounds.tvalid && rounds.tready) taken = ctl.cycle;
      if (stop_lead > -1000 && target < 0) begin
        target = env.sb.performed[REG_START] + stop_lead;
        if (ctl.cycle > target - 2) win_log::error($sformatf("STOP aimed at cycle %0d, too close to the START", target));
      end
      if (target >= 0 && ctl.cycle == target - 2) begin
        issued = 1;
        fork
          env.axil.write(REG_STOP, $urandom, stop_resp, 0);
        join_none
      end
    end
    if (taken < 0) win_log::error("no round taken after the start");
    else if (offered >= taken) win_log::error($sformatf("first round offered in cycle %0d, not before the end of the check", offered));
  endtask

  // the STOP aimed at the first running cycle S + offset
  task automatic stop_at_check_end(win_stream s, int lead, int offset, ref int seen[7]);
    int offered, taken, done;
    int stops = env.sb.stop_packets_seen;
    int finals = env.sb.final_packets_seen;
    stop_resp = 2'b11;
    env.configure(s);
    watch_first_round(offered, taken, lead + offset);
    env.wait_end(200000);
    done = env.sb.performed[REG_STOP] - taken;
    finish_stop_run(2, offset, done, stop_resp, env.sb.stop_packets_seen != stops, done >= 0,
                    env.sb.final_packets_seen - finals, seen);
    streams++;
  endtask

  // the rule at the ports, beside the model's packets and registers
  task automatic finish_stop_run(int kind, int offset, int done, bit [1:0] resp, bit stopped, bit want_stop,
                                 int finals, ref int seen[7]);
    string names[3] = '{"final window", "empty end", "start check"};
    bit [31:0] status;
    bit [N_FRAME_MAX-1:0] frame;
    env.check_registers();
    env.read_reg(REG_STATUS, status);
    env.read_frame(frame);
    win_log::info($sformatf("%s: STOP performed at offset %0d, %s", names[kind], done,
                            stopped ? "stop packet" : "no effect"));
    if (done != offset) win_log::error($sformatf("%s: STOP performed at offset %0d, aimed at %0d", names[kind], done, offset));
    else seen[offset + 4]++;
    if (resp != 2'b00) win_log::error($sformatf("%s: STOP at offset %0d got response %0d", names[kind], done, resp));
    if (stopped != want_stop)
      win_log::error($sformatf("%s: STOP at offset %0d %s", names[kind], done,
                               want_stop ? "had no effect, expected a stop packet" : "was followed by a stop packet"));
    if (status[1:0] != ST_IDLE) win_log::error($sformatf("%s: state %0d after the stream", names[kind], status[1:0]));
    if (finals != (kind < 2 || !want_stop))
      win_log::error($sformatf("%s: %0d final packets without the stop flag, expected %0d", names[kind], finals,
                               kind < 2 || !want_stop));
  endtask

  // a two-beat packet with another tag right behind each window's result, 0 to 4 cycles after its
  // last beat, with every status behind every kind of result
  task automatic stale_behind_result();
    win_mode own[$] = '{MODE_TRUE, MODE_INVALID, MODE_ABORTED, MODE_REJECTED_LATE, MODE_NO_CORR, MODE_BAD_STATUS};
    bit [N_FRAME_MAX-1:0] frame;
    enable_irq();
    for (int status = 0; status < 5; status++)
      for (int pass = 0; pass < 4; pass++) begin
        win_stream s = make(1);
        bit missing = 0;
        for (int gap = 0; gap < 5; gap++) if (env.sb.behind_seen[status][gap] == 0) missing = 1;
        if (!missing) break;
        if (!s.randomize() with { bad_pct == 0; m <= 64; n <= 64; w inside {[1:3]}; c == 1; ref_mode == 0;
                                   rounds == 30 + w; data_pm inside {[0:20]}; w * (n + m) + m + pad <= VARS_MAX; })
          win_log::error("stream randomize failed");
        env.responder.modes.delete();
        for (int gap = 0; gap < 5; gap++)
          foreach (own[k]) begin
            win_behind spec = new();
            spec.gap = gap;
            spec.status = status < 4 ? status : win_knobs::pick(4, 15);
            spec.follows = $urandom % 2;
            env.responder.modes.push_back(own[k]);
            env.responder.behind.push_back(spec);
          end
        run(s, 0);
        env.read_frame(frame);
        env.responder.behind.delete();
      end
    for (int status = 0; status < 5; status++) begin
      string line = $sformatf("stale status %s behind a result, gaps 0 to 4:", status < 4 ? $sformatf("%0d", status) : "4-15");
      for (int gap = 0; gap < 5; gap++) begin
        line = {line, $sformatf(" %0d", env.sb.behind_seen[status][gap])};
        if (env.sb.behind_seen[status][gap] == 0)
          win_log::error($sformatf("no stale packet of status %0d %0d cycles behind a result", status, gap));
      end
      win_log::info(line);
    end
  endtask
endclass

// the model alone against packets worked out by hand from the specification
class win_model_check;
  win_model model;
  int cycle;
  int checked;

  function void expect_text(string text, string what);
    if (text != "") win_log::error($sformatf("model self-test, %s: %s", what, text));
  endfunction

  function void step(int count = 1);
    repeat (count) begin
      model.tick(cycle);
      cycle++;
    end
  endfunction

  function void write(bit [14:0] addr, bit [31:0] data);
    expect_text(model.host_write(cycle, addr, data, model.write_response(addr, cycle, model.state) == 2 ? 2'b10 : 2'b00),
                $sformatf("write %h", addr));
    step();
  endfunction

  function void send_round(bit [63:0] beats[$], bit last);
    foreach (beats[b]) begin
      expect_text(model.round_beat(cycle, beats[b], last, b == beats.size() - 1), "round");
      step();
    end
  endfunction

  function void expect_write(bit [31:0] addr, bit [31:0] data, bit [1:0] resp);
    expect_text(model.dec_write(cycle, addr, data), "m_axil write");
    step(2);
    expect_text(model.dec_response(cycle, resp), "m_axil response");
    step();
    checked++;
  endfunction

  function void expect_synd(bit [63:0] beats[$], bit [23:0] user);
    foreach (beats[b]) begin
      expect_text(model.synd_beat(cycle, cycle, beats[b], user, b == beats.size() - 1, b), "syndrome beat");
      step();
    end
    checked++;
  endfunction

  function void send_result(bit [63:0] beats[$], bit [7:0] tag);
    foreach (beats[b]) begin
      model.res_beat(cycle, beats[b], tag, b == beats.size() - 1);
      step();
    end
  endfunction

  function void expect_commit(bit [63:0] beats[$]);
    if (model.commits.size() == 0) win_log::error("model self-test: no commit packet expected");
    foreach (beats[b]) begin
      expect_text(model.commit_beat(cycle, beats[b], b == beats.size() - 1, b), "commit beat");
      step();
    end
    checked++;
  endfunction

  function void run();
    bit [31:0] data, known;
    bit [1:0] resp;
    model = new();
    cycle = 10;

    // m 3, n 4, W 2, C 1, N 6, no reference round
    write(REG_CFG_M, 3);
    write(REG_CFG_N, 4);
    write(REG_CFG_WINDOW, 32'h0102);
    write(REG_CFG_VARS, 6);
    write(REG_DEC_BASE, 32'h1000);
    write(REG_RESULT_TIMEOUT, 2);
    write(MAP_BASE + 0, map_entry(KIND_DATA, 0, 0));
    write(MAP_BASE + 4, map_entry(KIND_DATA, 0, 2));
    write(MAP_BASE + 8, map_entry(KIND_MEAS, 0, 1));
    write(MAP_BASE + 12, map_entry(KIND_DATA, 1, 1));
    write(MAP_BASE + 16, 32'h0fff_0f00);
    write(MAP_BASE + 20, map_entry(KIND_MEAS, 1, 2));
    write(REG_IRQ_ENABLE, 8'hff);
    write(REG_START, 0);
    step(20);
    if (model.state != ST_RUN) win_log::error("model self-test: start refused");
    send_round('{64'b010}, 0);
    send_round('{64'hffff_fff0_0000_0003}, 0);
    expect_write(32'h1044, 0, 0);
    send_round('{64'b111}, 1);
    expect_synd('{64'h0a}, 24'h000600);
    send_result('{64'h0007_0002_0500_1000, 64'h1234, 64'h2d}, 0);
    expect_commit('{64'h0002_0500_0000_1000, 64'h0000_0701_0000_0000, 64'h1});
    expect_write(32'h1044, 1, 0);
    expect_synd('{64'h23}, 24'h000601);
    send_result('{64'h0003_0000_0900_1100, 64'h0, 64'h2a}, 1);
    expect_commit('{64'h0000_0900_0001_1101, 64'h0000_0302_0000_0001, 64'h6});
    if (model.frame[3:0] != 4'b0111 || model.reference[2:0] != 3'b011 || model.state != ST_IDLE)
      win_log::error($sformatf("model self-test: frame %b reference %b state %0d", model.frame[3:0],
                               model.reference[2:0], model.state));

    // reference round, a long round, a submit error
    write(REG_CFG_MODE, 1);
    write(REG_START, 0);
    step(20);
    send_round('{64'b101}, 0);
    send_round('{64'b111, 64'h0}, 0);
    send_round('{64'b001}, 1);
    expect_write(32'h1044, 2, 2'b10);
    expect_commit('{64'h0000_0000_0401_6f02, 64'h0000_0002_0000_0001, 64'h0});
    model.read(cycle + 10, REG_CNT_BAD, data, resp, known);
    if (data != 1 || known != 32'hffff_ffff) win_log::error($sformatf("model self-test: CNT_BAD %0d", data));
    model.read(cycle + 10, REG_CNT_WINDOWS, data, resp, known);
    if (data != 3) win_log::error($sformatf("model self-test: CNT_WINDOWS %0d", data));

    // a timeout, then the late result drained as stale
    write(REG_CFG_MODE, 0);
    write(REG_START, 0);
    step(20);
    send_round('{64'b100}, 0);
    send_round('{64'b100}, 1);
    expect_text(model.dec_write(cycle, 32'h1044, 3), "submit");
    step();
    expect_text(model.dec_response(cycle, 0), "submit response");
    step();
    expect_synd('{64'h04}, 24'h000603);
    step(509);
    if (model.writes.size() != 0) win_log::error("model self-test: abort one cycle early");
    step();
    expect_write(32'h1048, 3, 0);
    send_result('{64'h0000_0000_0000_0200, 64'h0}, 3);
    expect_commit('{64'h0000_0000_0501_cf03, 64'h0000_0002_0000_0000, 64'h0});
    model.read(cycle, REG_CNT_STALE, data, resp, known);
    if (data != 1) win_log::error($sformatf("model self-test: CNT_STALE %0d", data));
    if (model.irq_status != 8'b1011_0111) win_log::error($sformatf("model self-test: IRQ_STATUS %b", model.irq_status));
    if (model.writes.size() + model.synd.size() + model.commits.size() != 0)
      win_log::error("model self-test: expectations left over");
    win_log::info($sformatf("model self-test: %0d items checked", checked));
  endfunction
endclass
