class win_knobs;
  int axil_delay = 3;
  int beat_gap_pct = 10;
  int round_gap = 4;
  int synd_ready_pct = 80;
  int commit_ready_pct = 80;
  int dec_ready_pct = 70;
  int dec_b_delay = 3;
  int dec_b_min = 0;
  bit early_results;
  int res_delay = 30;
  int res_gap_pct = 10;
  bit commit_hold;
  bit commit_step;
  int commit_open_at = -1;

  static function int pick(int low, int high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  static function bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction
endclass

// decoder answers, one per window
typedef enum int {
  MODE_TRUE,
  MODE_RANDOM,
  MODE_INVALID,
  MODE_ABORTED,
  MODE_NO_CORR,
  MODE_REJECTED,
  MODE_REJECTED_LATE,
  MODE_SHORT,
  MODE_LONG,
  MODE_BAD_STATUS,
  MODE_TLAST0,
  MODE_STALE_TAG,
  MODE_FOREIGN_TAG,
  MODE_LATE,
  MODE_NONE,
  MODE_SUBMIT_ERROR
} win_mode;

// one stream: settings, a sparse check matrix, a variable numbering with its map, and the errors
class win_stream;
  rand int m;
  rand int n;
  rand int w;
  rand int c;
  rand bit ref_mode;
  rand int rounds;
  rand int data_pm;
  rand int meas_pm;
  rand int bad_pct;
  rand int drop_pct;
  rand int pad;
  rand bit no_errors;

  constraint sizes_c {
    m dist {[1:16] :/ 3, [17:130] :/ 3, [131:M_ROUND_MAX] :/ 1};
    n dist {[1:32] :/ 3, [33:200] :/ 3, [201:N_FRAME_MAX] :/ 1};
    w inside {[1:W_MAX]};
    c inside {[1:w]};
    w * m <= CHECKS_MAX;
    rounds dist {[1:8] :/ 1, [9:60] :/ 3, [61:200] :/ 1};
    data_pm inside {[0:40]};
    meas_pm inside {[0:40]};
    bad_pct dist {0 :/ 3, [1:15] :/ 1};
    drop_pct inside {[0:10]};
    pad inside {[0:3]};
    no_errors dist {0 :/ 9, 1 :/ 1};
  }

  int checks_of[][$];
  int col_kind[$];
  int col_round[$];
  int col_index[$];
  bit [31:0] map[$];
  int vars;
  bit all_columns;
  bit [N_FRAME_MAX-1:0] data_err[];
  bit [M_ROUND_MAX-1:0] meas_err[];
  bit [M_ROUND_MAX-1:0] raw[];
  int shape[];
  bit [N_FRAME_MAX-1:0] truth_before[];

  function void post_randomize();
    build();
  endfunction

  // columns of the window matrix convention, shuffled, cut to the build's limit
  function void build();
    int order[$];
    int kinds[$], rounds_of[$], index_of[$];
    bit [N_FRAME_MAX-1:0] cumulative;
    checks_of = new[n];
    for (int q = 0; q < n; q++) begin
      int weight = win_knobs::pick(1, m < 3 ? m : 3);
      for (int k = 0; k < weight; k++) begin
        int check = win_knobs::pick(0, m - 1);
        if (!(check inside {checks_of[q]})) checks_of[q].push_back(check);
      end
    end
    for (int r = 0; r < w; r++)
      for (int q = 0; q < n; q++) begin
        kinds.push_back(KIND_DATA);
        rounds_of.push_back(r);
        index_of.push_back(q);
      end
    for (int r = 0; r < w; r++)
      for (int check = 0; check < m; check++) begin
        kinds.push_back(KIND_MEAS);
        rounds_of.push_back(r);
        index_of.push_back(check);
      end
    for (int check = 0; check < m; check++) begin
      kinds.push_back(KIND_NONE);
      rounds_of.push_back(0);
      index_of.push_back(check);
    end
    for (int k = 0; k < pad; k++) begin
      kinds.push_back(-1);
      rounds_of.push_back(0);
      index_of.push_back(0);
    end
    foreach (kinds[k]) order.push_back(k);
    order.shuffle();
    all_columns = 1;
    while (order.size() > VARS_MAX) begin
      int k = order.pop_back();
      if (kinds[k] >= 0) all_columns = 0;
    end
    col_kind.delete();
    col_round.delete();
    col_index.delete();
    map.delete();
    foreach (order[k]) begin
      int kind = kinds[order[k]];
      col_kind.push_back(kind);
      col_round.push_back(rounds_of[order[k]]);
      col_index.push_back(index_of[order[k]]);
      if (kind == KIND_NONE || kind < 0) map.push_back(map_entry(KIND_NONE, $urandom, $urandom) & 32'h0fff_0ffc);
      else map.push_back(map_entry(kind, rounds_of[order[k]], index_of[order[k]]) | ($urandom & 32'hf000_f0fc));
    end
    vars = map.size();

    data_err = new[rounds];
    meas_err = new[rounds];
    raw = new[rounds];
    shape = new[rounds];
    truth_before = new[rounds + 1];
    cumulative = 0;
    truth_before[0] = 0;
    for (int t = 0; t < rounds; t++) begin
      bit [M_ROUND_MAX-1:0] syndrome = 0;
      data_err[t] = 0;
      meas_err[t] = 0;
      if (!no_errors) begin
        for (int q = 0; q < n; q++) data_err[t][q] = ($urandom % 1000) < data_pm;
        if (t != rounds - 1)
          for (int check = 0; check < m; check++) meas_err[t][check] = ($urandom % 1000) < meas_pm;
      end
      cumulative ^= data_err[t];
      for (int q = 0; q < n; q++)
        if (cumulative[q]) for (int k = 0; k < checks_of[q].size(); k++) syndrome[checks_of[q][k]] ^= 1'b1;
      raw[t] = syndrome ^ meas_err[t];
      shape[t] = win_knobs::chance(bad_pct) ? win_knobs::pick(1, 2) : 0;
      if (shape[t] == 1 && ceil64(m) < 2) shape[t] = 2;
      truth_before[t+1] = truth_before[t] ^ (ref_mode && t == 0 ? '0 : data_err[t]);
    end
  endfunction

  function int round_beats();
    return ceil64(m);
  endfunction

  // beats of round t as sent, junk above m in the last beat
  function void round_packet(int t, output bit [63:0] beats[$]);
    int count = round_beats();
    beats.delete();
    if (shape[t] == 1) count = win_knobs::pick(1, round_beats() - 1);
    if (shape[t] == 2) count = round_beats() + win_knobs::pick(1, 3);
    for (int b = 0; b < count; b++) begin
      bit [63:0] word = {$urandom, $urandom};
      for (int i = 0; i < 64; i++) if (64 * b + i < m) word[i] = raw[t][64*b+i];
      beats.push_back(word);
    end
  endfunction

  function void settings(output bit [31:0] cfg_window);
    cfg_window = {19'd0, 5'(c), 3'd0, 5'(w)};
  endfunction
endclass

class win_round;
  bit [63:0] beats[$];
  bit last;
  int gap;
endclass

class win_axil_master;
  virtual win_axil_if vif;
  virtual win_ctl_if ctl;
  win_knobs knobs;
  semaphore lock;

  function new(virtual win_axil_if vif, virtual win_ctl_if ctl, win_knobs knobs);
    this.vif = vif;
    this.ctl = ctl;
    this.knobs = knobs;
    lock = new(1);
  endfunction

  function void idle();
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.rready = 0;
    vif.awaddr = 0;
    vif.wdata = 0;
    vif.wstrb = 0;
    vif.araddr = 0;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  task automatic write(bit [14:0] addr, bit [31:0] data, output bit [1:0] resp, input int delay = -1);
    int epoch;
    lock.get();
    epoch = ctl.resets;
    fork
      begin
        wait_cycles(delay >= 0 ? delay : win_knobs::pick(0, knobs.axil_delay));
        vif.awaddr <= addr;
        vif.awvalid <= 1;
        do @(posedge vif.clk); while (!(vif.awvalid && vif.awready && ctl.rst_n) && ctl.resets == epoch);
        vif.awvalid <= 0;
      end
      begin
        wait_cycles(delay >= 0 ? delay : win_knobs::pick(0, knobs.axil_delay));
        vif.wdata <= data;
        vif.wstrb <= $urandom;
        vif.wvalid <= 1;
        do @(posedge vif.clk); while (!(vif.wvalid && vif.wready && ctl.rst_n) && ctl.resets == epoch);
        vif.wvalid <= 0;
      end
    join
    if (ctl.resets == epoch && delay < 0) wait_cycles(win_knobs::pick(0, knobs.axil_delay));
    vif.bready <= 1;
    do @(posedge vif.clk); while (!(vif.bready && vif.bvalid && ctl.rst_n) && ctl.resets == epoch);
    resp = ctl.resets == epoch ? vif.bresp : 2'b11;
    vif.bready <= 0;
    lock.put();
  endtask

  // a write and a read offered in the same cycle, so that both wait together
  task automatic write_and_read(bit [14:0] write_addr, bit [31:0] write_data, bit [14:0] read_addr,
                                output bit [31:0] data);
    int epoch;
    lock.get();
    epoch = ctl.resets;
    vif.awaddr <= write_addr;
    vif.wdata <= write_data;
    vif.wstrb <= 4'hf;
    vif.araddr <= read_addr;
    vif.awvalid <= 1;
    vif.wvalid <= 1;
    vif.arvalid <= 1;
    vif.bready <= 1;
    vif.rready <= 1;
    fork
      begin
        do @(posedge vif.clk); while (!(vif.awvalid && vif.awready) && ctl.resets == epoch);
        vif.awvalid <= 0;
      end
      begin
        do @(posedge vif.clk); while (!(vif.wvalid && vif.wready) && ctl.resets == epoch);
        vif.wvalid <= 0;
      end
      begin
        do @(posedge vif.clk); while (!(vif.arvalid && vif.arready) && ctl.resets == epoch);
        vif.arvalid <= 0;
      end
      begin
        do @(posedge vif.clk); while (!(vif.bvalid && vif.bready) && ctl.resets == epoch);
        vif.bready <= 0;
      end
      begin
        do @(posedge vif.clk); while (!(vif.rvalid && vif.rready) && ctl.resets == epoch);
        data = vif.rdata;
        vif.rready <= 0;
      end
    join
    lock.put();
  endtask

  task automatic read(bit [14:0] addr, output bit [31:0] data, output bit [1:0] resp, input int delay = -1);
    int epoch;
    lock.get();
    epoch = ctl.resets;
    wait_cycles(delay >= 0 ? delay : win_knobs::pick(0, knobs.axil_delay));
    vif.araddr <= addr;
    vif.arvalid <= 1;
    do @(posedge vif.clk); while (!(vif.arvalid && vif.arready && ctl.rst_n) && ctl.resets == epoch);
    vif.arvalid <= 0;
    if (ctl.resets == epoch && delay < 0) wait_cycles(win_knobs::pick(0, knobs.axil_delay));
    vif.rready <= 1;
    do @(posedge vif.clk); while (!(vif.rready && vif.rvalid && ctl.rst_n) && ctl.resets == epoch);
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 0;
    lock.put();
  endtask
endclass

class win_round_source;
  virtual win_stream_if vif;
  virtual win_ctl_if ctl;
  win_knobs knobs;
  mailbox #(win_round) rounds;
  int sent;
  int queued;

  function new(virtual win_stream_if vif, virtual win_ctl_if ctl, win_knobs knobs);
    this.vif = vif;
    this.ctl = ctl;
    this.knobs = knobs;
    rounds = new();
  endfunction

  function void idle();
    vif.tvalid = 0;
    vif.tdata = 0;
    vif.tuser = 0;
    vif.tlast = 0;
  endfunction

  function void add(win_round round);
    queued++;
    void'(rounds.try_put(round));
  endfunction

  function void flush();
    win_round round;
    while (rounds.try_get(round)) sent++;
  endfunction

  task automatic send(win_round round);
    int epoch = ctl.resets;
    repeat (round.gap) @(posedge vif.clk);
    for (int i = 0; i < round.beats.size(); i++) begin
      if (i > 0) while (win_knobs::chance(knobs.beat_gap_pct)) @(posedge vif.clk);
      if (ctl.resets != epoch) break;
      vif.tdata <= round.beats[i];
      vif.tuser <= {23'd0, i == round.beats.size() - 1 ? round.last : 1'($urandom)};
      vif.tlast <= i == round.beats.size() - 1;
      vif.tvalid <= 1;
      do @(posedge vif.clk); while (!(vif.tvalid && vif.tready && ctl.rst_n) && ctl.resets == epoch);
      vif.tvalid <= 0;
      vif.tlast <= 0;
      if (ctl.resets != epoch) break;
    end
    vif.tvalid <= 0;
    vif.tlast <= 0;
  endtask

  task automatic run();
    win_round round;
    forever begin
      rounds.get(round);
      send(round);
      sent++;
    end
  endtask
endclass

class win_sink;
  virtual win_stream_if vif;
  virtual win_ctl_if ctl;
  win_knobs knobs;
  bit holding;

  function new(virtual win_stream_if vif, win_knobs knobs, virtual win_ctl_if ctl = null);
    this.vif = vif;
    this.knobs = knobs;
    this.ctl = ctl;
  endfunction

  // commit_step takes one beat at a time and holds the last beat of a final packet, and from the cycle
  // commit_open_at, which needs ctl, the sink is ready whatever the other knobs say
  task automatic run();
    int stall;
    bit first = 1;
    bit final_packet;
    forever begin
      @(posedge vif.clk);
      if (ctl != null && !ctl.rst_n) first = 1;
      else begin
        if (vif.tvalid && first) final_packet = vif.tdata[16];
        if (vif.tvalid && vif.tready) first = vif.tlast;
      end
      holding = knobs.commit_step && vif.tvalid && vif.tlast && final_packet && !vif.tready;
      if (ctl != null && knobs.commit_open_at >= 0 && ctl.cycle + 1 >= knobs.commit_open_at) vif.tready <= 1;
      else if (knobs.commit_hold) vif.tready <= 0;
      else if (knobs.commit_step) vif.tready <= vif.tvalid && !vif.tready && !(vif.tlast && final_packet);
      else if (stall > 0) begin
        stall--;
        vif.tready <= 0;
      end else if (!win_knobs::chance(knobs.commit_ready_pct)) begin
        stall = win_knobs::pick(0, 6);
        vif.tready <= 0;
      end else vif.tready <= 1;
    end
  endtask
endclass

class win_job;
  bit [7:0] tag;
  win_mode mode;
  int number;
  bit waiting;
  bit has_synd;
  bit aborted;
  bit answered;
  bit [63:0] synd[$];
endclass

class win_result;
  bit [63:0] beats[$];
  bit [7:0] tag;
  int ready_cycle;
  win_result behind;
  int behind_gap;
endclass

// a two-beat packet with another tag, sent gap cycles after the last beat of a window's result
class win_behind;
  int gap;
  int status;
  bit follows;
endclass

// stands in for the decoder: m_axil slave, syndrome sink and result source
class win_responder;
  virtual win_dec_if dec;
  virtual win_stream_if synd;
  virtual win_stream_if res;
  virtual win_ctl_if ctl;
  win_knobs knobs;
  win_stream stream;
  bit [31:0] dec_base;

  win_mode modes[$];
  win_mode default_mode = MODE_TRUE;
  int mode_weights[16];
  bit random_modes;

  win_job jobs[$];
  win_result results[$];
  win_behind behind[$];
  int submits;
  int aborts;
  int strays;
  int syndromes;
  int sent_results;
  int jobs_by_mode[16];
  bit drain_all;
  bit silent;
  bit in_submit;

  int cov_mode;

  covergroup mode_cg;
    mode_cp: coverpoint cov_mode { bins mode[] = {[0:15]}; }
  endgroup

  // frame as committed and the next window's first round, from the commit stream
  bit [N_FRAME_MAX-1:0] frame_seen;
  int next_t0;

  function new(virtual win_dec_if dec, virtual win_stream_if synd, virtual win_stream_if res,
               virtual win_ctl_if ctl, win_knobs knobs);
    this.dec = dec;
    this.synd = synd;
    this.res = res;
    this.ctl = ctl;
    this.knobs = knobs;
    mode_cg = new();
  endfunction

  function void idle();
    dec.awready = 0;
    dec.wready = 0;
    dec.bvalid = 0;
    dec.bresp = 0;
    synd.tready = 0;
    res.tvalid = 0;
    res.tdata = 0;
    res.tuser = 0;
    res.tlast = 0;
  endfunction

  function void reset();
    jobs.delete();
    results.delete();
    behind.delete();
  endfunction

  function void new_stream(win_stream s);
    stream = s;
    frame_seen = 0;
    next_t0 = s.ref_mode ? 1 : 0;
  endfunction

  function win_mode next_mode();
    if (modes.size() > 0) return modes.pop_front();
    if (random_modes) begin
      int total = 0;
      int draw;
      foreach (mode_weights[k]) total += mode_weights[k];
      draw = $urandom % total;
      foreach (mode_weights[k]) begin
        if (draw < mode_weights[k]) return win_mode'(k);
        draw -= mode_weights[k];
      end
    end
    return default_mode;
  endfunction

  // commit headers move the responder's view of t0 and of the frame
  function void commit_seen(bit [63:0] beats[$]);
    if (beats[0][17] || beats.size() < 2) return;
    if (beats[1][39:32] == 0) return;
    next_t0 = beats[1][31:0] + beats[1][39:32];
    for (int b = 2; b < beats.size(); b++) frame_seen[64*(b-2)+:64] ^= beats[b];
  endfunction

  // true correction of the window at t0: the injected errors of its rounds, the data errors of
  // failed rounds folded into round 0, and the round-0 events still left on the columns of kind none
  function void true_correction(win_job job, int t0, output bit correction[]);
    win_stream s = stream;
    bit [N_FRAME_MAX-1:0] pending;
    bit [CHECKS_MAX-1:0] events;
    bit [CHECKS_MAX-1:0] residual;
    correction = new[s.vars];
    if (s == null) return;
    pending = (t0 <= s.rounds ? s.truth_before[t0] : s.truth_before[s.rounds]) ^ frame_seen;
    events = 0;
    foreach (job.synd[b]) for (int i = 0; i < 64; i++) if (64 * b + i < s.w * s.m) events[64*b+i] = job.synd[b][i];
    residual = events;
    for (int v = 0; v < s.vars; v++) begin
      int t = t0 + s.col_round[v];
      int r = s.col_round[v];
      int index = s.col_index[v];
      bit value = 0;
      if (s.col_kind[v] == KIND_DATA) begin
        if (t < s.rounds) value = s.data_err[t][index];
        if (r == 0) value ^= pending[index];
        if (value) for (int k = 0; k < s.checks_of[index].size(); k++) residual[r * s.m + s.checks_of[index][k]] ^= 1'b1;
      end else if (s.col_kind[v] == KIND_MEAS) begin
        if (t < s.rounds) value = s.meas_err[t][index];
        if (value) begin
          residual[r * s.m + index] ^= 1'b1;
          if (r < s.w - 1) residual[(r + 1) * s.m + index] ^= 1'b1;
        end
      end
      correction[v] = value;
    end
    for (int v = 0; v < s.vars; v++)
      if (s.col_kind[v] == KIND_NONE && residual[s.col_index[v]]) begin
        correction[v] = 1;
        residual[s.col_index[v]] = 0;
      end
  endfunction

  function win_result make_result(win_job job, int status, bit with_correction, int extra_beats = 0,
                                  int tag = -1);
    win_result result = new();
    bit correction[];
    int vars = stream == null ? 1 : stream.vars;
    int beats = ceil64(vars) + extra_beats;
    bit [63:0] header = {16'($urandom), 16'($urandom), 8'($urandom), 8'($urandom), 3'($urandom),
                         with_correction, 4'(status), 8'(job.tag)};
    result.tag = tag >= 0 ? tag : job.tag;
    if (status == 3) header[23:16] = 8'h01 + $urandom % 5;
    result.beats.push_back(header);
    result.beats.push_back({$urandom, $urandom});
    if (!with_correction && extra_beats == 0) return result;
    if (job.mode == MODE_RANDOM || job.mode == MODE_SHORT || job.mode == MODE_LONG || stream == null) begin
      correction = new[vars];
      foreach (correction[v]) correction[v] = $urandom % 8 == 0;
    end else true_correction(job, next_t0, correction);
    for (int b = 0; b < beats; b++) begin
      bit [63:0] word = 0;
      for (int i = 0; i < 64; i++) begin
        int v = 64 * b + i;
        // junk above N must be ignored
        word[i] = v < vars ? correction[v] : $urandom % 4 == 0;
      end
      result.beats.push_back(word);
    end
    return result;
  endfunction

  function void queue_result(win_result result, int delay);
    result.ready_cycle = ctl.cycle + delay;
    results.push_back(result);
  endfunction

  // the answer of a job once its syndrome is in, or at once for a rejection
  function void answer(win_job job);
    int delay = win_knobs::pick(0, knobs.res_delay);
    int status = win_knobs::pick(0, 2);
    if (job.answered) return;
    job.answered = 1;
    case (job.mode)
      MODE_TRUE: queue_result(make_result(job, 0, 1), delay);
      MODE_RANDOM: queue_result(make_result(job, status, 1), delay);
      MODE_INVALID: queue_result(make_result(job, 1, 1), delay);
      MODE_ABORTED: queue_result(make_result(job, 2, 1), delay);
      MODE_NO_CORR: queue_result(make_result(job, status, 0), delay);
      MODE_REJECTED, MODE_REJECTED_LATE: queue_result(make_result(job, 3, $urandom % 2), delay);
      MODE_SHORT: begin
        win_result result = make_result(job, status, 1, -win_knobs::pick(1, 2));
        if (result.beats.size() < 2) result.beats.push_back(0);
        queue_result(result, delay);
      end
      MODE_LONG: queue_result(make_result(job, status, $urandom % 2, win_knobs::pick(1, 2)), delay);
      MODE_BAD_STATUS: queue_result(make_result(job, win_knobs::pick(4, 15), $urandom % 2), delay);
      MODE_TLAST0: begin
        win_result result = make_result(job, status, $urandom % 2);
        while (result.beats.size() > 1) void'(result.beats.pop_back());
        queue_result(result, delay);
      end
      MODE_STALE_TAG: begin
        queue_result(make_result(job, status, $urandom % 2, 0, 8'(job.tag - 1)), delay);
        queue_result(make_result(job, 0, 1), delay);
      end
      MODE_FOREIGN_TAG: begin
        queue_result(make_result(job, status, $urandom % 2, 0, 8'(job.tag + win_knobs::pick(1, 254))), delay);
        queue_result(make_result(job, 0, 1), delay);
      end
      default: job.answered = 0;
    endcase
    if (job.answered && behind.size() > 0)
      for (int k = results.size() - 1; k >= 0; k--)
        if (results[k].tag == job.tag) begin
          attach_behind(results[k], job, behind.pop_front());
          break;
        end
  endfunction

  // the tag of a window up to 200 before, never that of the job or of a window soon after it
  function void attach_behind(win_result result, win_job job, win_behind spec);
    win_result stale = new();
    stale.tag = 8'(job.tag - win_knobs::pick(1, 200));
    stale.beats.push_back({16'($urandom), 16'($urandom), 8'($urandom), 8'($urandom), 3'($urandom), spec.follows,
                           4'(spec.status), stale.tag});
    stale.beats.push_back({$urandom, $urandom});
    result.behind = stale;
    result.behind_gap = spec.gap;
  endfunction

  function void submit(bit [7:0] tag, output bit [1:0] resp);
    win_job job = new();
    job.tag = tag;
    job.mode = next_mode();
    job.number = submits++;
    jobs_by_mode[job.mode]++;
    cov_mode = job.mode;
    mode_cg.sample();
    resp = 0;
    if (job.mode == MODE_SUBMIT_ERROR) begin
      resp = $urandom % 2 ? 2'b10 : 2'b11;
      return;
    end
    job.waiting = job.mode != MODE_REJECTED;
    jobs.push_back(job);
    if (job.mode == MODE_REJECTED) answer(job);
  endfunction

  function void abort(bit [7:0] tag);
    aborts++;
    foreach (jobs[k])
      if (jobs[k].tag == tag && !jobs[k].aborted) begin
        jobs[k].aborted = 1;
        jobs[k].waiting = 0;
        if (jobs[k].mode == MODE_LATE) begin
          win_result result = make_result(jobs[k], 2, 0);
          queue_result(result, win_knobs::pick(0, 50));
          jobs[k].answered = 1;
        end else if (!jobs[k].answered && jobs[k].mode != MODE_NONE) begin
          queue_result(make_result(jobs[k], 2, 0), win_knobs::pick(0, 10));
          jobs[k].answered = 1;
        end
        break;
      end
  endfunction

  function bit wants_packet();
    if (drain_all) return 1;
    foreach (jobs[k]) if (jobs[k].waiting || jobs[k].aborted && !jobs[k].has_synd) return 1;
    return 0;
  endfunction

  task automatic run_writes();
    bit [31:0] addr, data;
    bit have_aw, have_w;
    forever begin
      @(posedge ctl.clk);
      if (!ctl.rst_n) begin
        have_aw = 0;
        have_w = 0;
        in_submit = 0;
        dec.awready <= 0;
        dec.wready <= 0;
        dec.bvalid <= 0;
        continue;
      end
      if (dec.awvalid && dec.awready) begin
        have_aw = 1;
        addr = dec.awaddr;
      end
      if (dec.wvalid && dec.wready) begin
        have_w = 1;
        data = dec.wdata;
      end
      if (have_aw && have_w) begin
        bit [1:0] resp = 0;
        int epoch = ctl.resets;
        dec.awready <= 0;
        dec.wready <= 0;
        if (addr[11:0] == 12'(dec_base + DEC_SUBMIT)) begin
          submit(data[7:0], resp);
          in_submit = 1;
        end
        else if (addr[11:0] == 12'(dec_base + DEC_ABORT)) begin
          abort(data[7:0]);
          resp = $urandom % 8 == 0 ? 2'b10 : 2'b00;
        end else resp = 2'b10;
        repeat (win_knobs::pick(knobs.dec_b_min, knobs.dec_b_delay)) @(posedge ctl.clk);
        if (ctl.resets == epoch) begin
          dec.bresp <= resp;
          dec.bvalid <= 1;
          do @(posedge ctl.clk); while (!(dec.bvalid && dec.bready && ctl.rst_n) && ctl.resets == epoch);
          dec.bvalid <= 0;
        end
        in_submit = 0;
        have_aw = 0;
        have_w = 0;
        continue;
      end
      dec.awready <= !have_aw && win_knobs::chance(knobs.dec_ready_pct);
      dec.wready <= !have_w && win_knobs::chance(knobs.dec_ready_pct);
    end
  endtask

  task automatic run_synd();
    bit open;
    win_job job;
    forever begin
      @(posedge ctl.clk);
      if (!ctl.rst_n) begin
        open = 0;
        synd.tready <= 0;
        continue;
      end
      if (synd.tvalid && synd.tready) begin
        if (!open) begin
          job = null;
          foreach (jobs[k])
            if (jobs[k].waiting && jobs[k].tag == synd.tuser[7:0]) begin
              job = jobs[k];
              break;
            end
          if (job == null) begin
            strays++;
            foreach (jobs[k])
              if (jobs[k].aborted && !jobs[k].has_synd && jobs[k].tag == synd.tuser[7:0]) begin
                jobs[k].has_synd = 1;
                break;
              end
          end else job.synd.delete();
          open = 1;
        end
        if (job != null) job.synd.push_back(synd.tdata);
        if (synd.tlast) begin
          open = 0;
          if (job != null) begin
            syndromes++;
            job.waiting = 0;
            job.has_synd = 1;
            answer(job);
          end
        end
      end
      if (!open) synd.tready <= wants_packet() && win_knobs::chance(knobs.synd_ready_pct);
      else synd.tready <= win_knobs::chance(knobs.synd_ready_pct);
    end
  endtask

  task automatic run_results();
    win_result result;
    forever begin
      @(posedge ctl.clk);
      // a result goes out after its submit's response, as from a decoder next to the manager, unless
      // the test wants it ahead
      if (!ctl.rst_n || results.size() == 0 || results[0].ready_cycle > ctl.cycle || silent ||
          in_submit && !knobs.early_results)
        continue;
      result = results.pop_front();
      begin
        int epoch = ctl.resets;
        send_result(result, epoch, knobs.res_gap_pct);
        if (result.behind != null && ctl.resets == epoch) begin
          repeat (result.behind_gap) @(posedge ctl.clk);
          send_result(result.behind, epoch, 0);
        end
      end
    end
  endtask

  task automatic send_result(win_result result, int epoch, int gap_pct);
    foreach (result.beats[i]) begin
      if (i > 0) while (win_knobs::chance(gap_pct)) @(posedge ctl.clk);
      if (ctl.resets != epoch) break;
      res.tdata <= result.beats[i];
      res.tuser <= {16'd0, result.tag};
      res.tlast <= i == result.beats.size() - 1;
      res.tvalid <= 1;
      do @(posedge ctl.clk); while (!(res.tvalid && res.tready && ctl.rst_n) && ctl.resets == epoch);
      res.tvalid <= 0;
      res.tlast <= 0;
      if (ctl.resets != epoch) break;
    end
    sent_results++;
  endtask
endclass
