class win_packet;
  bit [63:0] beats[$];
  bit [23:0] user;
  int window = -1;
  int dead = -1;
  bit stop;
  bit final_flag;
  bit failed;
  win_packet alt;
endclass

class win_write;
  bit [31:0] addr;
  bit [31:0] data;
  bit abort;
endclass

// one window from its forming to its commit packet, for the cycle bound
class win_window;
  int number;
  bit [7:0] tag;
  int t0;
  int count;
  bit final_flag;
  int span_start;
  int extra;
  win_packet synd;
  bit job;
  bit [N_FRAME_MAX-1:0] update;
  bit [M_ROUND_MAX-1:0] boundary_raw;
  bit [M_ROUND_MAX-1:0] boundary_fix;
  bit bad;
endclass

// transaction-level model of chv_win_top, written from the interface specification.
// For every cycle c in order: irq_clear() for an IRQ_STATUS write performed in c, then round_beat(),
// res_beat(), dec_write() (first cycle a write is offered), dec_response(), synd_beat() and
// commit_beat() for the transfers of c, then tick(c), then host_write() for any other register write
// performed in c, whose effect starts in c + 1. Expected m_axil writes, syndrome packets and commit
// packets wait in writes, synd and commits; dec_write(), synd_beat() and commit_beat() compare
// against them and return an error text or "". read() predicts a register and the mask of its bits
// known at that time. Where the specification leaves a cycle open (the end of the start check), the
// model takes it from what the ports show.
class win_model;
  // settings and map
  int m, n, w, c, vars;
  bit ref_mode;
  bit [31:0] dec_base;
  int timeout;
  bit [31:0] map[VARS_MAX];
  bit map_loaded;
  bit [7:0] irq_enable;

  // stream
  int state;
  bit stopping;
  bit [7:0] start_code;
  int start_entry;
  int check_code;
  int check_entry;
  int check_end;
  bit [N_FRAME_MAX-1:0] frame;
  bit [M_ROUND_MAX-1:0] reference;
  bit ref_loaded;
  bit ref_bad;
  bit first_window;
  bit [31:0] rounds_in;
  int t0;
  bit last_seen;
  int length;
  bit [M_ROUND_MAX-1:0] raw[int];
  bit bad[int];
  int round_end[int];
  int start_end;

  // round packet in progress
  bit round_open;
  bit round_ring;
  int round_beat_count;
  bit round_bad;
  bit [M_ROUND_MAX-1:0] round_bits;

  // window and decoder side
  localparam int PH_WAIT = 0;
  localparam int PH_SUBMIT = 1;
  localparam int PH_JOB = 2;
  localparam int PH_RESULT = 3;
  localparam int PH_TIMEOUT = 4;
  localparam int PH_ABORT = 5;
  localparam int PH_ABORT_WAIT = 6;
  localparam int PH_COMMIT = 7;
  localparam int PH_STOP = 8;
  int phase;
  int window_count;
  win_window cur;
  bit submit_seen;
  int deadline;
  int abort_deadline;
  bit abort_result;
  int prev_end;
  int ref_end;
  bit commit_started;

  // result packet in progress
  bit res_open;
  bit res_window;
  bit res_for_stop;
  int res_beats;
  bit [63:0] res_header;
  bit res_early;
  int beat_extra;

  // expectations
  win_write writes[$];
  win_packet synd[$];
  win_packet commits[$];

  // registers
  bit [7:0] irq_status;
  bit [7:0] irq_unknown;
  bit [7:0] irq_racing;
  int irq_unsure_until;
  int settle_until;
  bit [31:0] cnt_rounds, cnt_bad, cnt_dropped, cnt_windows, cnt_failed, cnt_stale, cnt_timeouts;

  // tallies for the tests
  int windows_done;
  int causes[6];
  int stops;
  int stale_seen;

  function new();
    reset();
  endfunction

  function void reset();
    m = 0;
    n = 0;
    w = 0;
    c = 0;
    vars = 0;
    ref_mode = 0;
    dec_base = 0;
    timeout = 'h80;
    map_loaded = 0;
    irq_enable = 0;
    state = ST_IDLE;
    stopping = 0;
    start_code = 0;
    start_entry = 0;
    frame = 0;
    reference = 0;
    ref_loaded = 0;
    ref_bad = 0;
    first_window = 0;
    rounds_in = 0;
    t0 = 0;
    last_seen = 0;
    length = 0;
    raw.delete();
    bad.delete();
    round_end.delete();
    round_open = 0;
    phase = PH_WAIT;
    window_count = 0;
    cur = null;
    submit_seen = 0;
    res_open = 0;
    writes.delete();
    synd.delete();
    commits.delete();
    commit_started = 0;
    irq_status = 0;
    irq_unknown = 0;
    irq_racing = 0;
    irq_unsure_until = -1;
    settle_until = -1;
    {cnt_rounds, cnt_bad, cnt_dropped, cnt_windows, cnt_failed, cnt_stale, cnt_timeouts} = 0;
  endfunction

  function int round_beats();
    return ceil64(m);
  endfunction

  function int slots_used();
    int used = int'(rounds_in) - t0 + (round_open && round_ring);
    if (state == ST_IDLE) return 0;
    if (ref_mode && !ref_loaded && rounds_in > 0) used = 1 + (round_open && round_ring);
    return used < 0 ? 0 : used;
  endfunction

  // a packet whose job is dead may stay presented until a later submit, so only live ones count
  function int live_synd();
    int count = 0;
    foreach (synd[k]) if (synd[k].dead < 0) count++;
    return count;
  endfunction

  function bit busy();
    return phase != PH_WAIT || round_open || res_open || commits.size() > 0 || live_synd() > 0 ||
        writes.size() > 0 || state == ST_CHECK;
  endfunction

  // a bit whose event time is open and that a clear met in that time is unknown after the event
  function void raise(int bit_index, int cycle, int unsure = 0);
    irq_status[bit_index] = 1;
    irq_unknown[bit_index] = irq_racing[bit_index];
    if (unsure > 0 && cycle + unsure > irq_unsure_until) irq_unsure_until = cycle + unsure;
  endfunction

  // a dropped round, a long bad round or a stale result can set its bit at any of its beats
  function bit unsure(int cycle);
    return cycle <= irq_unsure_until || round_open && (!round_ring || round_bad) || res_open && !res_window;
  endfunction

  // expected irq output one cycle after the state it is taken from, or -1 when not known
  function int irq_expected(int cycle);
    if (unsure(cycle)) return -1;
    if ((irq_unknown & irq_enable) != 0 && (irq_status & irq_enable & ~irq_unknown) == 0) return -1;
    return |(irq_status & irq_enable);
  endfunction

  // host side

  static function bit mapped(bit [14:0] addr);
    bit [14:0] offset = {addr[14:2], 2'b00};
    if (offset <= REG_CNT_CLEAR) return 1;
    if (offset >= FRAME_BASE && offset < FRAME_BASE + 4 * FRAME_WORDS) return 1;
    if (offset >= MAP_BASE && int'(offset) < int'(MAP_BASE) + 4 * VARS_MAX) return 1;
    return 0;
  endfunction

  static function bit is_setting(bit [14:0] offset);
    return offset >= REG_CFG_M && offset <= REG_RESULT_TIMEOUT;
  endfunction

  // expected response of a write performed in a cycle with the given state, -1 for either
  function int write_response(bit [14:0] addr, int cycle, int state_then);
    bit [14:0] offset = {addr[14:2], 2'b00};
    if (!mapped(addr)) return 2;
    if (is_setting(offset) || offset >= MAP_BASE) begin
      if (state_then == ST_CHECK && cycle <= check_end && check_code != ERR_NONE) return -1;
      return state_then == ST_IDLE ? 0 : 2;
    end
    return 0;
  endfunction

  // a write performed in cycle - 1, whose response is first valid in cycle; state_then is the state
  // in the cycle of the write, before that cycle's transfers, and resp is what the port returned,
  // which decides only where the start check may or may not have ended
  function string host_write(int cycle, bit [14:0] addr, bit [31:0] data, bit [1:0] resp, int state_then = -1);
    bit [14:0] offset = {addr[14:2], 2'b00};
    int want;
    string text = "";
    if (state == ST_CHECK && cycle > check_end) finish_check(cycle);
    if (state_then < 0 || state_then == ST_CHECK) state_then = state;
    want = write_response(addr, cycle, state_then);
    if (want == -1) begin
      want = resp;
      if (resp == 0) finish_check(cycle);
    end
    if (resp != want) text = $sformatf("s_axil write %h data %h: response %0d, expected %0d", addr, data, resp, want);
    if (want != 0) return text;
    if (offset >= MAP_BASE) begin
      map[(offset - MAP_BASE) / 4] = data;
      map_loaded = 1;
      return text;
    end
    case (offset)
      REG_CFG_M: m = data[10:0];
      REG_CFG_N: n = data[11:0];
      REG_CFG_WINDOW: begin
        w = data[4:0];
        c = data[12:8];
      end
      REG_CFG_VARS: vars = data[12:0];
      REG_CFG_MODE: ref_mode = data[0];
      REG_DEC_BASE: dec_base = data;
      REG_RESULT_TIMEOUT: timeout = data[23:0];
      REG_START: start_request(cycle, state_then);
      REG_STOP: stop_request(cycle);
      REG_IRQ_ENABLE: irq_enable = data[7:0];
      REG_CNT_CLEAR: {cnt_rounds, cnt_bad, cnt_dropped, cnt_windows, cnt_failed, cnt_stale, cnt_timeouts} = 0;
      default: ;
    endcase
    return text;
  endfunction

  // an IRQ_STATUS clear performed in cycle, ahead of that cycle's events, so that a bit set in the
  // same cycle stays set
  function void irq_clear(int cycle, bit [7:0] data);
    // only the bits whose events have open cycles can race a clear
    bit [7:0] racing = unsure(cycle) ? data & 8'hf8 : 8'd0;
    irq_status &= ~data;
    irq_unknown |= racing;
    irq_racing |= racing;
  endfunction

  // predicted read data and the mask of its bits that are known now
  function void read(int cycle, bit [14:0] addr, output bit [31:0] data, output bit [1:0] resp, output bit [31:0] known);
    bit [14:0] offset = {addr[14:2], 2'b00};
    // counters and STATUS may take a few cycles after the last transfer of an event
    bit quiet = !busy() && !stopping && !unsure(cycle) && cycle > settle_until;
    data = 0;
    resp = mapped(addr) ? 2'b00 : 2'b10;
    known = 32'hffff_ffff;
    if (!mapped(addr)) return;
    if (offset >= MAP_BASE) return;
    if (offset >= FRAME_BASE) begin
      int word = (offset - FRAME_BASE) / 4;
      data = frame[32*word+:32];
      if (phase == PH_COMMIT || phase == PH_RESULT || state == ST_CHECK) known = 0;
      return;
    end
    case (offset)
      REG_ID: data = 32'h4348574D;
      REG_BUILD0: data = {16'(N_FRAME_MAX), 16'(M_ROUND_MAX)};
      REG_BUILD1: data = {8'(SLOTS), 8'(W_MAX), 16'(VARS_MAX)};
      REG_BUILD2: data = 32'(CHECKS_MAX);
      REG_CFG_M: data = m;
      REG_CFG_N: data = n;
      REG_CFG_WINDOW: data = {19'd0, 5'(c), 3'd0, 5'(w)};
      REG_CFG_VARS: data = vars;
      REG_CFG_MODE: data = ref_mode;
      REG_DEC_BASE: data = dec_base;
      REG_RESULT_TIMEOUT: data = timeout;
      REG_STATUS: begin
        data = {8'd0, 8'(window_count), 1'b0, 7'(slots_used()), 3'd0, synd.size() > 0, last_seen,
                phase == PH_JOB, 2'(state)};
        known = 32'hffff_fff7;
        if (!quiet) known = 0;
      end
      REG_START_ERROR: begin
        data = {3'd0, 13'(start_entry), 8'd0, start_code};
        if (start_code < ERR_MAP_KIND) known = 32'h0000_00ff;
        if (state == ST_CHECK) known = 0;
      end
      REG_IRQ_STATUS: begin
        data = irq_status;
        known = {24'hffffff, ~irq_unknown};
        if (unsure(cycle)) known = 32'hffff_ff00;
      end
      REG_IRQ_ENABLE: data = irq_enable;
      REG_ROUNDS_IN: data = rounds_in;
      REG_ROUNDS_DONE: data = t0;
      REG_CNT_ROUNDS: data = cnt_rounds;
      REG_CNT_BAD: data = cnt_bad;
      REG_CNT_DROPPED: data = cnt_dropped;
      REG_CNT_WINDOWS: data = cnt_windows;
      REG_CNT_FAILED: data = cnt_failed;
      REG_CNT_STALE: data = cnt_stale;
      REG_CNT_TIMEOUTS: data = cnt_timeouts;
      default: data = 0;
    endcase
    if (offset >= REG_ROUNDS_IN && offset <= REG_CNT_TIMEOUTS && !quiet) known = 0;
  endfunction

  // adopt an IRQ_STATUS read while no event is in doubt
  function void irq_read(bit [7:0] value, int cycle);
    if (!unsure(cycle)) begin
      irq_status = (irq_status & ~irq_unknown) | (value & irq_unknown);
      irq_unknown = 0;
    end
  endfunction

  // start check

  function void start_request(int cycle, int state_then);
    if (state_then != ST_IDLE || state != ST_IDLE) begin
      start_code = ERR_BUSY;
      raise(IRQ_START_REFUSED, cycle, 4);
      return;
    end
    state = ST_CHECK;
    check_code = ERR_NONE;
    check_entry = 0;
    if (m == 0 || m > M_ROUND_MAX) check_code = ERR_M_RANGE;
    else if (n == 0 || n > N_FRAME_MAX) check_code = ERR_N_RANGE;
    else if (w == 0 || w > W_MAX) check_code = ERR_W_RANGE;
    else if (c == 0 || c > w) check_code = ERR_C_RANGE;
    else if (w * m > CHECKS_MAX) check_code = ERR_CHECKS_RANGE;
    else if (vars == 0 || vars > VARS_MAX) check_code = ERR_VARS_RANGE;
    else if (timeout == 0) check_code = ERR_TIMEOUT_ZERO;
    else if (!map_loaded) check_code = ERR_MAP_NOT_LOADED;
    else
      for (int v = 0; v < vars; v++) begin
        int kind = map[v][1:0];
        int round = map[v][11:8];
        int index = map[v][27:16];
        check_entry = v;
        if (kind == KIND_ILLEGAL) check_code = ERR_MAP_KIND;
        else if (kind != KIND_NONE && round >= w) check_code = ERR_MAP_ROUND;
        else if (kind == KIND_DATA && index >= n || kind == KIND_MEAS && index >= m) check_code = ERR_MAP_INDEX;
        if (check_code != ERR_NONE) break;
      end
    check_end = cycle + (vars > VARS_MAX || vars == 0 ? VARS_MAX : vars + 1) / 2 + 8;
    if (check_end + 3 > irq_unsure_until) irq_unsure_until = check_end + 3;
  endfunction

  // the check ended by cycle at the latest
  function void finish_check(int cycle);
    if (state != ST_CHECK) return;
    start_code = check_code;
    start_entry = check_code >= ERR_MAP_KIND ? check_entry : 0;
    if (check_code != ERR_NONE) begin
      state = ST_IDLE;
      raise(IRQ_START_REFUSED, cycle, 3);
      return;
    end
    raise(IRQ_STARTED, cycle, 3);
    state = ST_RUN;
    stopping = 0;
    frame = 0;
    reference = 0;
    ref_loaded = !ref_mode;
    ref_bad = 0;
    first_window = 1;
    rounds_in = 0;
    t0 = 0;
    last_seen = 0;
    length = 0;
    raw.delete();
    bad.delete();
    round_end.delete();
    phase = PH_WAIT;
    start_end = cycle;
    prev_end = cycle;
  endfunction

  function void stop_request(int cycle);
    if (state == ST_CHECK && cycle > check_end) finish_check(cycle);
    if (state != ST_RUN) return;
    state = ST_STOP;
    stopping = 1;
    stops++;
    // the empty end of a reference-only stream may not have begun while the reference loads
    if (phase == PH_COMMIT && cur == null && commits.size() > 0 && commits[0].window < 0 && !commits[0].stop &&
        !commit_started && cycle <= ref_end + round_beats() + 8) begin
      commits[0].alt = new();
      commits[0].alt.beats.push_back(64'(1) << 16 | 64'(1) << 17 | 64'(15) << 8);
      commits[0].alt.beats.push_back(64'(t0));
      commits[0].alt.stop = 1;
      commits[0].alt.final_flag = 1;
    end
    case (phase)
      PH_WAIT: stop_packet();
      PH_SUBMIT:
        if (!submit_seen) begin
          // the window was formed here but its submit was not yet on the port
          void'(writes.pop_back());
          window_count--;
          cur = null;
          stop_packet();
        end
      PH_JOB: begin
        if (cur.synd != null && cur.synd.dead < 0) cur.synd.dead = cycle;
        begin_abort(cycle);
      end
      default: ;
    endcase
  endfunction

  function void begin_abort(int cycle);
    win_write write = new();
    write.addr = dec_base + DEC_ABORT;
    write.data = cur.tag;
    write.abort = 1;
    writes.push_back(write);
    phase = PH_ABORT;
    abort_result = 0;
  endfunction

  function void stop_packet();
    win_packet packet = new();
    packet.beats.push_back(64'(1) << 16 | 64'(1) << 17 | 64'(15) << 8);
    packet.beats.push_back(64'(t0));
    packet.stop = 1;
    packet.final_flag = 1;
    commits.push_back(packet);
    phase = PH_STOP;
    cur = null;
  endfunction

  // rounds

  function string round_beat(int cycle, bit [63:0] data, bit user, bit last);
    string text = "";
    if (state == ST_CHECK && (cycle > check_end || !round_open && check_code == ERR_NONE)) finish_check(cycle);
    if (state == ST_CHECK && !round_open && check_code != ERR_NONE) finish_check(cycle);
    if (!round_open) begin
      round_open = 1;
      round_ring = state == ST_RUN && !last_seen;
      round_beat_count = 0;
      round_bad = 0;
      round_bits = 0;
      if (round_ring && slots_used() > SLOTS)
        text = $sformatf("round %0d taken while all %0d slots hold rounds that are not committed", rounds_in, SLOTS);
      if (!round_ring) raise(IRQ_DROPPED, cycle);
    end
    if (round_ring) begin
      if (round_beat_count < round_beats()) round_bits[64*round_beat_count+:64] = data;
      if (last && round_beat_count < round_beats() - 1) round_bad = 1;
      if (round_beat_count == round_beats() - 1 && !last) begin
        round_bad = 1;
        raise(IRQ_BAD_ROUND, cycle);
      end
    end
    round_beat_count++;
    if (!last) return text;
    settle_until = cycle + 4;
    round_open = 0;
    if (!round_ring) begin
      cnt_dropped++;
      raise(IRQ_DROPPED, cycle, 3);
      return text;
    end
    for (int i = m; i < M_ROUND_MAX; i++) round_bits[i] = 0;
    raw[rounds_in] = round_bits;
    bad[rounds_in] = round_bad;
    round_end[rounds_in] = cycle;
    cnt_rounds++;
    if (round_bad) begin
      cnt_bad++;
      raise(IRQ_BAD_ROUND, cycle, 3);
    end
    if (user) begin
      last_seen = 1;
      length = rounds_in + 1;
    end
    rounds_in++;
    if (ref_mode && !ref_loaded) begin
      reference = round_bad ? '0 : round_bits;
      ref_bad = round_bad;
      ref_loaded = 1;
      ref_end = cycle;
      t0 = 1;
      prev_end = cycle + round_beats() + 8;
      if (last_seen && state == ST_RUN) end_without_window();
    end
    try_form(cycle);
    return text;
  endfunction

  // a stream whose only round is its reference
  function void end_without_window();
    win_packet packet = new();
    packet.beats.push_back(64'(1) << 16 | 64'(15) << 8);
    packet.beats.push_back(64'(t0));
    packet.final_flag = 1;
    commits.push_back(packet);
    phase = PH_COMMIT;
    cur = null;
  endfunction

  // windows

  function void try_form(int cycle);
    win_window win;
    win_write write;
    bit [M_ROUND_MAX-1:0] prev;
    int bits;
    if (state != ST_RUN || phase != PH_WAIT || !ref_loaded) return;
    // four packets of dead jobs waiting behind a presented one hold back the forming
    if (synd.size() >= 5) return;
    if (!(rounds_in >= t0 + w || last_seen)) return;
    if (last_seen && t0 >= length) return;
    win = new();
    win.number = window_count;
    win.tag = window_count[7:0];
    window_count++;
    win.t0 = t0;
    win.final_flag = last_seen && t0 + w >= length;
    win.count = win.final_flag ? length - t0 : c;
    win.span_start = (prev_end > round_end[win.final_flag ? length - 1 : t0 + w - 1] ?
                      prev_end : round_end[win.final_flag ? length - 1 : t0 + w - 1]) + 1;
    win.bad = first_window && ref_bad;
    win.synd = new();
    win.synd.window = win.number;
    bits = w * m;
    win.synd.user = {16'(bits), win.tag};
    for (int b = 0; b < ceil64(bits); b++) win.synd.beats.push_back(0);
    prev = reference;
    for (int r = 0; r < w; r++) begin
      int t = t0 + r;
      bit [M_ROUND_MAX-1:0] now;
      bit [M_ROUND_MAX-1:0] events;
      bit past = win.final_flag && t >= length;
      if (!past && bad[t]) win.bad = 1;
      now = past || bad[t] ? prev : raw[t];
      events = now ^ prev;
      prev = now;
      if (r == win.count - 1) win.boundary_raw = now;
      for (int i = 0; i < m; i++) win.synd.beats[(r * m + i) / 64][(r * m + i) % 64] = events[i];
    end
    cur = win;
    write = new();
    write.addr = dec_base + DEC_SUBMIT;
    write.data = win.tag;
    writes.push_back(write);
    submit_seen = 0;
    phase = PH_SUBMIT;
  endfunction

  // decoder side

  // an m_axil write, at the first cycle its AW and W are presented
  function string dec_write(int cycle, bit [31:0] addr, bit [31:0] data);
    win_write want;
    if (writes.size() == 0) return $sformatf("m_axil write %h data %h not expected", addr, data);
    want = writes[0];
    if (phase == PH_SUBMIT && !want.abort) submit_seen = 1;
    if (addr != want.addr || data != want.data)
      return $sformatf("m_axil write %h data %h, expected %h data %h", addr, data, want.addr, want.data);
    return "";
  endfunction

  function string dec_response(int cycle, bit [1:0] resp);
    win_write done;
    if (writes.size() == 0) return "m_axil response without a write";
    done = writes.pop_front();
    if (!done.abort) begin
      if (resp != 0) begin
        if (stopping) stop_packet();
        else decide(cycle, CAUSE_SUBMIT_ERROR, 0);
        return "";
      end
      cur.job = 1;
      synd.push_back(cur.synd);
      deadline = cycle + 256 * timeout;
      if (stopping) begin
        cur.synd.dead = cycle;
        begin_abort(cycle);
      end else phase = PH_JOB;
      return "";
    end
    if (phase == PH_TIMEOUT) begin
      cnt_timeouts++;
      decide(cycle, CAUSE_TIMEOUT, 0);
    end else if (phase == PH_ABORT) begin
      phase = PH_ABORT_WAIT;
      abort_deadline = cycle + 256 * timeout;
      if (abort_result) stop_packet();
    end
    return "";
  endfunction

  function void res_beat(int cycle, bit [63:0] data, bit [7:0] user, bit last);
    beat_extra = 0;
    if (!res_open) begin
      res_open = 1;
      res_beats = 0;
      res_window = phase == PH_JOB && cur != null && user == cur.tag && cycle < deadline;
      res_for_stop = (phase == PH_ABORT || phase == PH_ABORT_WAIT) && cur != null && !abort_result && user == cur.tag;
      res_early = 0;
      if (res_window) begin
        phase = PH_RESULT;
        res_header = data;
        cur.update = 0;
        cur.boundary_fix = 0;
        cur.extra = 0;
        if (cur.synd.dead < 0) cur.synd.dead = cycle;
      end else begin
        cnt_stale++;
        stale_seen++;
        raise(IRQ_STALE, cycle);
      end
    end else if (res_window) take_correction(data);
    if (res_window && last && res_beats != expected_result_beats() - 1) res_early = 1;
    res_beats++;
    if (!last) return;
    settle_until = cycle + 4;
    res_open = 0;
    if (!res_window) begin
      raise(IRQ_STALE, cycle, 3);
      if (res_for_stop) begin
        abort_result = 1;
        if (phase == PH_ABORT_WAIT) stop_packet();
      end
      return;
    end
    if (res_early || res_header[11:8] > 3) decide(cycle, CAUSE_RESULT_FORMAT, 1);
    else if (res_header[11:8] == 3) decide(cycle, CAUSE_REJECTED, 1);
    else if (!res_header[12]) decide(cycle, CAUSE_NO_CORRECTION, 1);
    else decide(cycle, CAUSE_NONE, 1);
  endfunction

  function int expected_result_beats();
    return res_header[12] ? 2 + ceil64(vars) : 2;
  endfunction

  function void take_correction(bit [63:0] data);
    int b = res_beats - 2;
    int set = 0;
    beat_extra = 0;
    if (res_beats < 2 || !res_header[12] || b >= ceil64(vars)) return;
    for (int i = 0; i < 64; i++) begin
      int v = 64 * b + i;
      bit [31:0] entry;
      if (!data[i] || v >= vars) continue;
      set++;
      entry = map[v];
      if (entry[1:0] == KIND_DATA && entry[11:8] < cur.count) cur.update[entry[27:16]] ^= 1'b1;
      if (entry[1:0] == KIND_MEAS && entry[11:8] == cur.count - 1) cur.boundary_fix[entry[27:16]] ^= 1'b1;
    end
    if (set > 1) begin
      cur.extra += set - 1;
      beat_extra = set - 1;
    end
  endfunction

  // the window's outcome and its commit packet
  function void decide(int cycle, int cause, bit header);
    win_packet packet = new();
    bit [63:0] beat0;
    bit [63:0] beat1;
    bit [63:0] h = header ? res_header : 64'd0;
    bit corrected = cause == CAUSE_NONE;
    beat0 = {h[47:32], h[31:24], h[23:16], 8'(cause), 6'd0, 1'b0, cur.final_flag, cause == CAUSE_TIMEOUT,
             cause != CAUSE_NONE, cur.bad, corrected, header ? h[11:8] : 4'd15, cur.tag};
    beat1 = {8'd0, h[63:48], 8'(cur.count), 32'(cur.t0)};
    packet.beats.push_back(beat0);
    packet.beats.push_back(beat1);
    for (int b = 0; b < ceil64(n); b++) packet.beats.push_back(corrected ? cur.update[64*b+:64] : 64'd0);
    packet.window = cur.number;
    packet.final_flag = cur.final_flag;
    packet.failed = !corrected;
    commits.push_back(packet);
    if (corrected) begin
      frame ^= cur.update;
      reference = cur.boundary_raw ^ cur.boundary_fix;
    end
    t0 += cur.count;
    first_window = 0;
    causes[cause]++;
    phase = PH_COMMIT;
  endfunction

  // the output transfers, checked against the heads of the queues

  // presented is the cycle the beat was first valid
  function string synd_beat(int cycle, int presented, bit [63:0] data, bit [23:0] user, bit last, int index);
    win_packet want;
    bit [63:0] real_data;
    bit zero_ok, real_ok;
    string text = "";
    if (synd.size() == 0) return $sformatf("syndrome beat %h user %h not expected", data, user);
    want = synd[0];
    real_data = index < want.beats.size() ? want.beats[index] : 64'd0;
    real_ok = want.dead < 0 || presented <= want.dead + 1;
    zero_ok = want.dead >= 0 && presented > want.dead;
    if (user != want.user || last != (index == want.beats.size() - 1))
      text = $sformatf("syndrome beat %0d of window %0d: user %h last %b, expected %h %b", index, want.window,
                       user, last, want.user, index == want.beats.size() - 1);
    else if (!(real_ok && data == real_data || zero_ok && data == 0))
      text = $sformatf("syndrome beat %0d of window %0d presented in cycle %0d: %h, expected %h%s", index,
                       want.window, presented, data, real_ok ? real_data : 64'd0,
                       want.dead >= 0 ? $sformatf(" (job dead in cycle %0d)", want.dead) : "");
    if (last) begin
      void'(synd.pop_front());
      try_form(cycle);
    end
    return text;
  endfunction

  function string commit_beat(int cycle, bit [63:0] data, bit last, int index);
    win_packet want;
    string text = "";
    if (commits.size() == 0) return $sformatf("commit beat %h not expected", data);
    want = commits[0];
    if (index == 0 && want.alt != null && data != want.beats[0] && data == want.alt.beats[0]) begin
      commits[0] = want.alt;
      want = want.alt;
    end
    commit_started = !last;
    // a mismatch is reported and the packet still ends at the port's TLAST, to keep the model in step
    if (index >= want.beats.size() || data != want.beats[index] || last != (index == want.beats.size() - 1))
      text = $sformatf("commit beat %0d of %s: %h last %b, expected %h last %b", index,
                       want.stop ? "the stop packet" : $sformatf("window %0d", want.window), data, last,
                       index < want.beats.size() ? want.beats[index] : 64'd0, index == want.beats.size() - 1);
    if (!last) return text;
    settle_until = cycle + 4;
    void'(commits.pop_front());
    raise(IRQ_COMMIT, cycle);
    if (want.failed) raise(IRQ_FAILED, cycle);
    if (want.final_flag) raise(IRQ_END, cycle);
    if (want.window >= 0) begin
      cnt_windows++;
      windows_done++;
      if (want.failed) cnt_failed++;
    end
    prev_end = cycle;
    if (want.stop || want.final_flag && !stopping) begin
      state = ST_IDLE;
      stopping = 0;
      phase = PH_WAIT;
      cur = null;
      return text;
    end
    cur = null;
    if (stopping) stop_packet();
    else begin
      phase = PH_WAIT;
      try_form(cycle);
    end
    return text;
  endfunction

  function void tick(int cycle);
    if (!unsure(cycle)) irq_racing = 0;
    if (state == ST_CHECK && cycle >= check_end) finish_check(cycle);
    // the abort may be presented in the timeout cycle itself, so it is expected from the cycle before
    if (phase == PH_JOB && cycle + 1 >= deadline) begin
      if (cur.synd.dead < 0) cur.synd.dead = cycle + 1;
      begin_abort(cycle);
      phase = PH_TIMEOUT;
    end
    if (phase == PH_ABORT_WAIT && !abort_result && cycle >= abort_deadline) stop_packet();
    if (state == ST_RUN && phase == PH_WAIT) try_form(cycle);
  endfunction
endclass
