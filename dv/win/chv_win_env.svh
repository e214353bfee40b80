class win_sample;
  int cycle;
  bit rst_n;
  bit aw_v, aw_r, w_v, w_r, b_v, b_r, ar_v, ar_r, r_v, r_r;
  bit [14:0] aw_addr, ar_addr;
  bit [31:0] w_data, r_data;
  bit [1:0] b_resp, r_resp;
  bit round_v, round_r, round_last, round_user;
  bit [63:0] round_data;
  bit dec_aw_v, dec_aw_r, dec_w_v, dec_w_r, dec_b_v, dec_b_r;
  bit [31:0] dec_aw_addr, dec_w_data;
  bit [3:0] dec_w_strb;
  bit [1:0] dec_b_resp;
  bit synd_v, synd_r, synd_last;
  bit [63:0] synd_data;
  bit [23:0] synd_user;
  bit res_v, res_r, res_last;
  bit [63:0] res_data;
  bit [7:0] res_user;
  bit commit_v, commit_r, commit_last;
  bit [63:0] commit_data;
  bit irq;
endclass

class win_scoreboard;
  virtual win_ctl_if ctl;
  virtual win_axil_if axil;
  virtual win_dec_if dec;
  virtual win_stream_if round;
  virtual win_stream_if synd;
  virtual win_stream_if res;
  virtual win_stream_if commit;
  win_model model;
  win_responder responder;

  win_sample current;
  win_sample previous;
  bit have_previous;

  // s_axil in flight
  bit [14:0] aw_addr;
  bit [31:0] w_data;
  bit [14:0] ar_addr;
  bit [14:0] read_addr;
  int aw_cycle;
  int w_cycle;
  int read_seen = -1;
  bit read_open;
  bit [31:0] read_data;
  bit [31:0] read_known;
  bit [1:0] read_resp;
  int perform_state;
  int reads_checked;
  int writes_checked;

  // m_axil write in flight
  bit dec_open;
  bit dec_aw_done, dec_w_done;
  bit dec_waiting;

  // output packets in flight
  int synd_index;
  int synd_presented = -1;
  int commit_index;
  bit [63:0] commit_beats[$];
  int irq_want = -1;
  int res_owed;
  int irq_next = -1;
  bit previous_irq;
  int last_decision = -1000;

  // cycle bound of the window being tracked
  win_window bound_win;
  int span_cycles;
  int waited;
  int earlier_beats;
  bit result_presented;
  int bound_checked;
  int least_slack = 1 << 30;
  int least_slack_window = -1;

  // counts for the summary
  int synd_packets;
  int commit_packets;
  int irq_checks;

  // coverage samples
  int cov_cause, cov_count, cov_stop_phase = -1, cov_start_code = -1;
  bit cov_final, cov_bad, cov_stop;
  int cov_short;
  int cov_m, cov_w, cov_c;
  int cov_offset;
  int stop_cycle = -100;
  int header_cycle = -100;
  int offsets_seen[3];
  int stop_phases[9];
  int performed[bit [14:0]];
  int stop_packets_seen;
  int final_packets_seen;
  int final_end = -1;
  int res_window_end = -100;
  int behind_seen[5][5];
  int final_short[4];
  bit cov_ref;

  covergroup window_cg;
    cause_cp: coverpoint cov_cause { bins cause[] = {[0:5]}; }
    final_cp: coverpoint cov_final;
    bad_cp: coverpoint cov_bad;
    stop_cp: coverpoint cov_stop;
    count_cp: coverpoint cov_count { bins zero = {0}; bins one = {1}; bins mid = {[2:W_MAX-1]}; bins max = {W_MAX}; }
    // C is at most W, so a final window below C is below W as well
    short_cp: coverpoint cov_short iff (cov_final && !cov_stop) {
      bins below_w = {2};
      bins below_both = {3};
    }
    cause_final: cross cause_cp, final_cp;
  endgroup

  covergroup offset_cg;
    offset_cp: coverpoint cov_offset { bins early = {-1}; bins same = {0}; bins late = {1}; }
  endgroup

  covergroup stream_cg;
    m_cp: coverpoint cov_m { bins one = {1}; bins beat = {[2:64]}; bins multi = {[65:M_ROUND_MAX-1]}; bins max = {M_ROUND_MAX}; }
    w_cp: coverpoint cov_w { bins one = {1}; bins mid = {[2:W_MAX-1]}; bins max = {W_MAX}; }
    c_cp: coverpoint cov_c { bins one = {1}; bins mid = {[2:W_MAX-1]}; bins max = {W_MAX}; }
    ref_cp: coverpoint cov_ref;
  endgroup

  covergroup event_cg;
    start_cp: coverpoint cov_start_code { bins code[] = {[0:12]}; }
    stop_cp: coverpoint cov_stop_phase {
      bins waiting = {0};
      bins submit = {1};
      bins job = {2};
      bins result = {3};
      bins timeout = {4};
      bins commit = {7};
    }
  endgroup


  function new(virtual win_ctl_if ctl, virtual win_axil_if axil, virtual win_dec_if dec, virtual win_stream_if round,
               virtual win_stream_if synd, virtual win_stream_if res, virtual win_stream_if commit);
    this.ctl = ctl;
    this.axil = axil;
    this.dec = dec;
    this.round = round;
    this.synd = synd;
    this.res = res;
    this.commit = commit;
    model = new();
    window_cg = new();
    stream_cg = new();
    event_cg = new();
    offset_cg = new();
  endfunction

  function void reset_state();
    model.reset();
    have_previous = 0;
    read_open = 0;
    read_seen = -1;
    dec_open = 0;
    dec_aw_done = 0;
    dec_w_done = 0;
    dec_waiting = 0;
    synd_index = 0;
    synd_presented = -1;
    commit_index = 0;
    commit_beats.delete();
    irq_want = -1;
    irq_next = -1;
    res_owed = 0;
    res_window_end = -100;
    bound_win = null;
  endfunction

  function win_sample capture();
    win_sample s = new();
    s.cycle = ctl.cycle;
    s.rst_n = ctl.rst_n;
    {s.aw_v, s.aw_r, s.w_v, s.w_r, s.b_v, s.b_r, s.ar_v, s.ar_r, s.r_v, s.r_r} =
        {axil.awvalid, axil.awready, axil.wvalid, axil.wready, axil.bvalid, axil.bready, axil.arvalid,
         axil.arready, axil.rvalid, axil.rready};
    s.aw_addr = axil.awaddr;
    s.ar_addr = axil.araddr;
    s.w_data = axil.wdata;
    s.r_data = axil.rdata;
    s.b_resp = axil.bresp;
    s.r_resp = axil.rresp;
    {s.round_v, s.round_r, s.round_last, s.round_user} = {round.tvalid, round.tready, round.tlast, round.tuser[0]};
    s.round_data = round.tdata;
    {s.dec_aw_v, s.dec_aw_r, s.dec_w_v, s.dec_w_r, s.dec_b_v, s.dec_b_r} =
        {dec.awvalid, dec.awready, dec.wvalid, dec.wready, dec.bvalid, dec.bready};
    s.dec_aw_addr = dec.awaddr;
    s.dec_w_data = dec.wdata;
    s.dec_w_strb = dec.wstrb;
    s.dec_b_resp = dec.bresp;
    {s.synd_v, s.synd_r, s.synd_last} = {synd.tvalid, synd.tready, synd.tlast};
    s.synd_data = synd.tdata;
    s.synd_user = synd.tuser;
    {s.res_v, s.res_r, s.res_last} = {res.tvalid, res.tready, res.tlast};
    s.res_data = res.tdata;
    s.res_user = res.tuser[7:0];
    {s.commit_v, s.commit_r, s.commit_last} = {commit.tvalid, commit.tready, commit.tlast};
    s.commit_data = commit.tdata;
    s.irq = ctl.irq;
    return s;
  endfunction

  bit debug = $test$plusargs("DEBUG");

  function void note(string text);
    if (debug) win_log::info(text);
  endfunction

  // bins hit, printed at the end so that runs can be merged
  int hits[string];

  static function string range_bin(int value, int max);
    if (value <= 1) return $sformatf("%0d", value);
    if (value == max) return "max";
    return "mid";
  endfunction

  function void hit(string name);
    hits[name]++;
  endfunction

  function void fail(string text);
    if (text != "") win_log::error(text);
  endfunction

  // every posedge: the cycle before is processed, because a register write performed in it is
  // only known from the response that the next cycle shows
  function void sample();
    current = capture();
    if (!current.rst_n) begin
      reset_state();
      return;
    end
    if (have_previous) process(previous, current);
    previous = current;
    have_previous = 1;
  endfunction

  function void hold_check(win_sample s, win_sample next);
    if (s.dec_aw_v && !s.dec_aw_r && (!next.dec_aw_v || next.dec_aw_addr != s.dec_aw_addr))
      fail($sformatf("m_axil AW dropped or changed before its transfer in cycle %0d", s.cycle));
    if (s.dec_w_v && !s.dec_w_r && (!next.dec_w_v || next.dec_w_data != s.dec_w_data))
      fail($sformatf("m_axil W dropped or changed before its transfer in cycle %0d", s.cycle));
    if (s.synd_v && !s.synd_r && (!next.synd_v || next.synd_data != s.synd_data || next.synd_user != s.synd_user ||
                                  next.synd_last != s.synd_last))
      fail($sformatf("syndrome beat dropped or changed before its transfer in cycle %0d", s.cycle));
    if (s.commit_v && !s.commit_r && (!next.commit_v || next.commit_data != s.commit_data ||
                                      next.commit_last != s.commit_last))
      fail($sformatf("commit beat dropped or changed before its transfer in cycle %0d", s.cycle));
    if (s.b_v && !s.b_r && (!next.b_v || next.b_resp != s.b_resp))
      fail($sformatf("s_axil B dropped or changed in cycle %0d", s.cycle));
    if (s.r_v && !s.r_r && (!next.r_v || next.r_data != s.r_data || next.r_resp != s.r_resp))
      fail($sformatf("s_axil R dropped or changed in cycle %0d", s.cycle));
  endfunction

  function void process(win_sample s, win_sample next);
    int cycle = s.cycle;
    bit write_done;
    hold_check(s, next);

    // irq, registered from the state of the cycle before
    if (debug && s.irq != previous_irq) note($sformatf("irq %b in cycle %0d", s.irq, cycle));
    previous_irq = s.irq;
    if (irq_want >= 0) begin
      irq_checks++;
      if (s.irq != irq_want)
        fail($sformatf("irq %b in cycle %0d, expected %b (IRQ_STATUS %h, IRQ_ENABLE %h)", s.irq, cycle, irq_want,
                       model.irq_status, model.irq_enable));
    end

    // a read is performed in the cycle before its response is first valid, and sees the registers
    // of that cycle, so a write waiting beside it is not seen
    if (s.ar_v && s.ar_r) ar_addr = s.ar_addr;
    if (next.rst_n && next.r_v && !(s.r_v && !s.r_r)) begin
      read_addr = ar_addr;
      model.read(cycle, ar_addr, read_data, read_resp, read_known);
    end

    // host write performed in this cycle; with no read beside it, that is the cycle after the later
    // of its address and data was taken
    if (s.aw_v && s.aw_r) begin
      aw_addr = s.aw_addr;
      aw_cycle = cycle;
    end
    if (s.w_v && s.w_r) begin
      w_data = s.w_data;
      w_cycle = cycle;
    end
    if (s.ar_v || read_open) read_seen = cycle;
    if (s.ar_v && s.ar_r) read_open = 1;
    if (s.r_v && s.r_r) read_open = 0;
    write_done = next.rst_n && next.b_v && !(s.b_v && !s.b_r);
    if (write_done && read_seen < (aw_cycle > w_cycle ? w_cycle : aw_cycle) && cycle != (aw_cycle > w_cycle ? aw_cycle : w_cycle) + 1)
      fail($sformatf("s_axil write %h performed in cycle %0d, its address taken in %0d and data in %0d", aw_addr, cycle,
                     aw_cycle, w_cycle));
    perform_state = model.state;
    if (write_done && {aw_addr[14:2], 2'b00} == REG_IRQ_STATUS && win_model::mapped(aw_addr)) model.irq_clear(cycle, w_data[7:0]);

    bound_cycle(s);
    check_round_ready(s);
    if (cycle >= 2 && s.res_r != (res_owed == 0))
      fail($sformatf("s_axis_res_tready %b in cycle %0d, %0d extra cycles owed for the last correction beat", s.res_r,
                     cycle, res_owed));
    if (res_owed > 0) res_owed--;

    // transfers
    if (s.round_v && s.round_r) begin
      if (!model.round_open) note($sformatf("round packet starts in cycle %0d, state %0d", cycle, model.state));
      fail(model.round_beat(cycle, s.round_data, s.round_user, s.round_last));
      if (s.round_last) note($sformatf("round packet ends in cycle %0d, %s", cycle, model.round_ring ? "ring" : "dropped"));
    end
    if (s.res_v && s.res_r) begin
      bit first = !model.res_open;
      if (first) begin
        note($sformatf("result packet tag %h starts in cycle %0d: %h", s.res_user, cycle, s.res_data));
        if (model.cur != null && s.res_user == model.cur.tag) begin
          header_cycle = cycle;
          header_offset(header_cycle - stop_cycle);
        end
      end
      model.res_beat(cycle, s.res_data, s.res_user, s.res_last);
      res_owed = model.beat_extra;
      // a stale packet whose first beat follows the last beat of the window's result closely
      if (first && !model.res_window && cycle - res_window_end - 1 inside {[0:4]}) begin
        int status = s.res_data[11:8] > 3 ? 4 : s.res_data[11:8];
        behind_seen[status][cycle - res_window_end - 1]++;
        hit($sformatf("behind:%0d_%0d", status, cycle - res_window_end - 1));
      end
      if (s.res_last && model.res_window) res_window_end = cycle;
    end
    if (s.synd_v && synd_presented < 0) note($sformatf("syndrome beat %0d presented in cycle %0d, user %h", synd_index, cycle, s.synd_user));
    if ((s.dec_aw_v || s.dec_w_v) && !dec_open) begin
      dec_open = 1;
      if (!(s.dec_aw_v && s.dec_w_v)) fail($sformatf("m_axil AW and W not offered together in cycle %0d", cycle));
      if (s.dec_w_strb != 4'hf) fail($sformatf("m_axil WSTRB %h", s.dec_w_strb));
      note($sformatf("m_axil write %h data %h presented in cycle %0d", s.dec_aw_addr, s.dec_w_data, cycle));
      fail(model.dec_write(cycle, s.dec_aw_addr, s.dec_w_data));
    end
    if (s.dec_aw_v && s.dec_aw_r) dec_aw_done = 1;
    if (s.dec_w_v && s.dec_w_r) dec_w_done = 1;
    if (s.dec_b_v && s.dec_b_r) begin
      if (!(dec_aw_done && dec_w_done)) fail($sformatf("m_axil response taken before the write in cycle %0d", cycle));
      note($sformatf("m_axil response %0d in cycle %0d", s.dec_b_resp, cycle));
      fail(model.dec_response(cycle, s.dec_b_resp));
      dec_open = 0;
      dec_aw_done = 0;
      dec_w_done = 0;
      dec_waiting = 0;
    end else if (dec_aw_done && dec_w_done) dec_waiting = 1;
    if (s.synd_v && synd_presented < 0) synd_presented = cycle;
    if (s.synd_v && s.synd_r) begin
      win_packet head = model.synd.size() > 0 ? model.synd[0] : null;
      if (bound_win != null && head != null && head.window != bound_win.number && cycle >= bound_win.span_start)
        earlier_beats++;
      fail(model.synd_beat(cycle, synd_presented, s.synd_data, s.synd_user, s.synd_last, synd_index));
      synd_index = s.synd_last ? 0 : synd_index + 1;
      if (s.synd_last) synd_packets++;
      synd_presented = -1;
    end
    if (s.commit_v && s.commit_r) begin
      win_packet head = model.commits.size() > 0 ? model.commits[0] : null;
      commit_beats.push_back(s.commit_data);
      fail(model.commit_beat(cycle, s.commit_data, s.commit_last, commit_index));
      commit_index = s.commit_last ? 0 : commit_index + 1;
      if (s.commit_last) begin
        note($sformatf("commit packet ends in cycle %0d: %h %h", cycle, commit_beats[0], commit_beats[1]));
        commit_packets++;
        if (commit_beats[0][17]) stop_packets_seen++;
        else if (commit_beats[0][16]) begin
          final_packets_seen++;
          final_end = cycle;
        end
        if (responder != null) responder.commit_seen(commit_beats);
        if (head != null) sample_commit(head, commit_beats, cycle);
        commit_beats.delete();
      end
    end
    model.tick(cycle);

    // a register write takes effect in the cycle of its response
    if (write_done && model.phase == model.PH_SUBMIT && (next.dec_aw_v || next.dec_w_v)) model.submit_seen = 1;
    if (write_done) begin
      bit [1:0] resp = next.b_resp;
      bit [14:0] offset = {aw_addr[14:2], 2'b00};
      performed[offset] = cycle;
      if (offset == REG_STOP && model.state == ST_RUN) begin
        cov_stop_phase = model.phase;
        event_cg.sample();
        hit($sformatf("stop_phase:%0d", model.phase));
        stop_phases[model.phase]++;
        stop_cycle = cycle + 1;
        header_offset(header_cycle - stop_cycle);
      end
      note($sformatf("host write %h data %h response %0d, effect in cycle %0d", aw_addr, w_data, resp, cycle + 1));
      fail(model.host_write(cycle + 1, aw_addr, w_data, resp, perform_state));
      writes_checked++;
    end
    if (s.r_v && s.r_r) check_read(cycle, read_addr, s.r_data, s.r_resp);
    if (bound_win == null && model.cur != null) start_bound(model.cur);
    irq_want = irq_next;
    irq_next = model.irq_expected(cycle + 1);
  endfunction

  // the intake is ready in every state but the check, and at a round's first beat while the ring is
  // full; a commit's decision can come a few cycles after the last result beat, hence the margin
  function void check_round_ready(win_sample s);
    bit want;
    if (model.phase == model.PH_COMMIT || model.phase == model.PH_RESULT) last_decision = s.cycle;
    if (!s.round_v || s.round_r || s.cycle < 1) return;
    if (model.state == ST_RUN && !model.round_open && model.slots_used() >= SLOTS) hit("ring_full");
    case (model.state)
      ST_IDLE, ST_STOP: want = 1;
      ST_RUN: want = model.round_open || model.last_seen ||
          model.slots_used() < SLOTS && s.cycle > last_decision + 8 && s.cycle > model.start_end + 2;
      default: want = 0;
    endcase
    if (want) fail($sformatf("s_axis_round_tready low in cycle %0d (state %0d, %0d slots in use)", s.cycle, model.state,
                             model.slots_used()));
  endfunction

  // a result header of the window's job close to a stop's cycle p
  function void header_offset(int offset);
    if (offset < -1 || offset > 1) return;
    cov_offset = offset;
    offset_cg.sample();
    hit($sformatf("header_offset:%0d", offset));
    offsets_seen[offset + 1]++;
  endfunction

  function void check_read(int cycle, bit [14:0] addr, bit [31:0] data, bit [1:0] resp);
    bit [31:0] want = read_data;
    bit [31:0] known = read_known;
    bit [1:0] want_resp = read_resp;
    reads_checked++;
    if (resp != want_resp) fail($sformatf("s_axil read %h: response %0d, expected %0d", addr, resp, want_resp));
    else if (((data ^ want) & known) != 0)
      fail($sformatf("s_axil read %h in cycle %0d: %h, expected %h (mask %h)", addr, cycle, data, want, known));
    if ({addr[14:2], 2'b00} == REG_IRQ_STATUS) model.irq_read(data[7:0], cycle);
    if ({addr[14:2], 2'b00} == REG_START_ERROR && known != 0) begin
      cov_start_code = data[7:0];
      event_cg.sample();
      hit($sformatf("start_code:%0d", data[7:0]));
    end
  endfunction

  function void sample_commit(win_packet head, bit [63:0] beats[$], int cycle);
    cov_cause = beats[0][31:24];
    cov_final = beats[0][16];
    cov_bad = beats[0][13];
    cov_stop = beats[0][17];
    cov_count = beats[1][39:32];
    cov_short = (cov_count < model.c) + 2 * (cov_count < model.w);
    window_cg.sample();
    hit($sformatf("cause:%0d", cov_cause));
    hit($sformatf("cause_final:%0d_%0d", cov_cause, cov_final));
    hit($sformatf("bad:%0d", cov_bad));
    hit($sformatf("stop:%0d", cov_stop));
    hit($sformatf("count:%s", range_bin(cov_count, W_MAX)));
    if (cov_final && !cov_stop && cov_short > 0) hit($sformatf("final_short:%0d", cov_short));
    if (cov_final && !cov_stop) final_short[cov_short]++;
    if (bound_win != null && head.window == bound_win.number) finish_bound(cycle);
  endfunction

  // cycle bound

  function void start_bound(win_window win);
    bound_win = win;
    span_cycles = 0;
    waited = 0;
    earlier_beats = 0;
    result_presented = 0;
  endfunction

  function void bound_cycle(win_sample s);
    bit wait_port, wait_result, in_queue, head;
    if (bound_win == null) return;
    if (model.cur != bound_win && model.phase != model.PH_COMMIT) begin
      // ended without a commit packet of its own (a stop)
      bound_win = null;
      return;
    end
    if (s.cycle < bound_win.span_start) return;
    span_cycles++;
    wait_port = s.dec_aw_v && !s.dec_aw_r || s.dec_w_v && !s.dec_w_r || s.synd_v && !s.synd_r ||
        s.commit_v && !s.commit_r;
    if (model.phase == model.PH_JOB && s.res_v && s.res_user == bound_win.tag && !model.res_open) result_presented = 1;
    in_queue = 0;
    foreach (model.synd[k]) if (model.synd[k] == bound_win.synd) in_queue = 1;
    head = model.synd.size() > 0 && model.synd[0] == bound_win.synd;
    wait_result = model.phase == model.PH_JOB && !result_presented && (!in_queue || !head || synd_index == 0);
    if (model.phase == model.PH_RESULT && !s.res_v) wait_result = 1;
    if (wait_port || dec_waiting || wait_result) waited++;
  endfunction

  function void finish_bound(int cycle);
    int limit = model.w * ceil64(model.m) + ceil64(model.vars) + ceil64(model.n) + bound_win.extra + earlier_beats +
        WIN_FIXED;
    int own = span_cycles - waited;
    bound_checked++;
    if (limit - own < least_slack) begin
      least_slack = limit - own;
      least_slack_window = bound_win.number;
    end
    if (own > limit)
      fail($sformatf("window %0d took %0d cycles of its own (span %0d, waiting %0d), bound %0d", bound_win.number, own,
                     span_cycles, waited, limit));
    bound_win = null;
  endfunction

  function bit settled();
    return !model.busy() && !dec_open && commit_index == 0 && model.state == ST_IDLE;
  endfunction
endclass

class win_env;
  virtual win_ctl_if ctl;
  win_knobs knobs;
  win_axil_master axil;
  win_round_source source;
  win_sink commit_sink;
  win_responder responder;
  win_scoreboard sb;
  win_stream stream;

  function new(virtual win_ctl_if ctl, virtual win_axil_if axil_vif, virtual win_dec_if dec_vif,
               virtual win_stream_if round_vif, virtual win_stream_if synd_vif, virtual win_stream_if res_vif,
               virtual win_stream_if commit_vif);
    this.ctl = ctl;
    knobs = new();
    axil = new(axil_vif, ctl, knobs);
    source = new(round_vif, ctl, knobs);
    commit_sink = new(commit_vif, knobs, ctl);
    responder = new(dec_vif, synd_vif, res_vif, ctl, knobs);
    sb = new(ctl, axil_vif, dec_vif, round_vif, synd_vif, res_vif, commit_vif);
    sb.responder = responder;
  endfunction

  function void idle();
    axil.idle();
    source.idle();
    responder.idle();
  endfunction

  task automatic start();
    fork
      source.run();
      commit_sink.run();
      responder.run_writes();
      responder.run_synd();
      responder.run_results();
      forever begin
        @(posedge ctl.clk);
        sb.sample();
      end
    join_none
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge ctl.clk);
  endtask

  task automatic write_reg(bit [14:0] addr, bit [31:0] data, input int delay = -1);
    bit [1:0] resp;
    axil.write(addr, data, resp, delay);
  endtask

  task automatic read_reg(bit [14:0] addr, output bit [31:0] data, input int delay = -1);
    bit [1:0] resp;
    axil.read(addr, data, resp, delay);
  endtask

  // settings and map of a stream
  task automatic configure(win_stream s, bit [31:0] dec_base = 32'h0000_0100, int timeout = 0, bit with_map = 1);
    bit [31:0] cfg_window;
    stream = s;
    s.settings(cfg_window);
    write_reg(REG_CFG_M, s.m | ($urandom & 32'hffff_f800));
    write_reg(REG_CFG_N, s.n | ($urandom & 32'hffff_f000));
    write_reg(REG_CFG_WINDOW, cfg_window);
    write_reg(REG_CFG_VARS, s.vars);
    write_reg(REG_CFG_MODE, s.ref_mode);
    write_reg(REG_DEC_BASE, dec_base);
    responder.dec_base = dec_base;
    if (timeout == 0) timeout = 4 + (s.vars + s.w * s.m) / 64;
    write_reg(REG_RESULT_TIMEOUT, timeout);
    if (with_map) for (int v = 0; v < s.vars; v++) write_reg(MAP_BASE + 15'(4 * v), s.map[v], 0);
    sb.cov_m = s.m;
    sb.cov_w = s.w;
    sb.cov_c = s.c;
    sb.cov_ref = s.ref_mode;
    sb.stream_cg.sample();
    sb.hit($sformatf("m:%s", s.m <= 1 ? "1" : s.m <= 64 ? "beat" : s.m == M_ROUND_MAX ? "max" : "multi"));
    sb.hit($sformatf("w:%s", win_scoreboard::range_bin(s.w, W_MAX)));
    sb.hit($sformatf("c:%s", win_scoreboard::range_bin(s.c, W_MAX)));
    sb.hit($sformatf("ref:%0d", s.ref_mode));
  endtask

  // start, then wait for the check to end
  task automatic start_stream(bit wait_check = 1);
    bit [31:0] status;
    write_reg(REG_START, $urandom, 0);
    responder.new_stream(stream);
    if (!wait_check) return;
    // the check takes at most ceil(N / 2) + 8 cycles
    wait_cycles((stream.vars + 1) / 2 + 8);
    read_reg(REG_STATUS, status, 0);
    if (status[1:0] == ST_CHECK)
      win_log::error($sformatf("start check still running %0d cycles after the start", (stream.vars + 1) / 2 + 8));
    wait_cycles(4);
  endtask

  function void queue_rounds(win_stream s, int first = 0, int last = -1, int gap = -1, bit flag_last = 1);
    if (last < 0) last = s.rounds - 1;
    for (int t = first; t <= last; t++) begin
      win_round r = new();
      s.round_packet(t, r.beats);
      r.last = flag_last && t == s.rounds - 1;
      r.gap = gap >= 0 ? gap : win_knobs::pick(0, knobs.round_gap);
      source.add(r);
    end
  endfunction

  // wait for the stream to end and every expected item to be seen
  task automatic wait_end(int limit = 2000000);
    int waited = 0;
    while (waited < limit && !(source.sent >= source.queued && sb.settled())) begin
      @(posedge ctl.clk);
      waited++;
    end
    if (waited >= limit)
      win_log::error($sformatf("stream did not end: state %0d phase %0d, %0d writes, %0d syndrome and %0d commit packets expected, %0d of %0d rounds sent",
                               sb.model.state, sb.model.phase, sb.model.writes.size(), sb.model.synd.size(),
                               sb.model.commits.size(), source.sent, source.queued));
    wait_cycles(8);
  endtask

  // every register the model knows, while the block is quiet
  task automatic check_registers();
    bit [31:0] value;
    bit [14:0] regs[$] = '{REG_ID, REG_BUILD0, REG_BUILD1, REG_BUILD2, REG_CFG_M, REG_CFG_N, REG_CFG_WINDOW,
                           REG_CFG_VARS, REG_CFG_MODE, REG_DEC_BASE, REG_RESULT_TIMEOUT, REG_START, REG_STOP,
                           REG_STATUS, REG_START_ERROR, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ROUNDS_IN,
                           REG_ROUNDS_DONE, REG_CNT_ROUNDS, REG_CNT_BAD, REG_CNT_DROPPED, REG_CNT_WINDOWS,
                           REG_CNT_FAILED, REG_CNT_STALE, REG_CNT_TIMEOUTS, REG_CNT_CLEAR};
    foreach (regs[k]) read_reg(regs[k], value);
  endtask

  task automatic read_frame(output bit [N_FRAME_MAX-1:0] frame);
    bit [31:0] value;
    for (int word = 0; word < FRAME_WORDS; word++) begin
      read_reg(FRAME_BASE + 15'(4 * word), value);
      frame[32*word+:32] = value;
    end
  endtask

  // the frame against the injected data errors of the committed rounds
  task automatic check_truth(win_stream s);
    bit [N_FRAME_MAX-1:0] frame;
    read_frame(frame);
    if (frame != s.truth_before[s.rounds])
      win_log::error($sformatf("frame differs from the injected data errors in %0d bits",
                               $countones(frame ^ s.truth_before[s.rounds])));
    else win_log::info($sformatf("frame equals the injected data errors (%0d bits)", $countones(frame)));
  endtask
endclass
