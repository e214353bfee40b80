class osd_expect;
  osd_job job;
  osd_result result;
  int first_cycle;
  int last_in_cycle;
  bit tied;
endclass

class osd_packet;
  bit [63:0] beats[$];
endclass

class osd_scoreboard;
  virtual osd_ctl_if ctl;
  virtual osd_axil_if axil;
  virtual osd_axi_if axi;
  virtual osd_stream_if s_axis;
  virtual osd_stream_if m_axis;
  osd_model model;

  // shadow registers and table
  osd_table image;
  osd_table committed;
  osd_table pending;
  int state;
  bit refused_flag;
  int commit_cycle;
  int table_n, table_m, table_e;
  osd_settings settings;
  bit [3:0] irq_enable;
  bit [3:0] irq_status;
  int cnt_in, cnt_out, cnt_drained, cnt_failed;
  bit abort_took;

  // jobs in flight
  osd_expect incoming;
  osd_expect expected[$];
  int in_block;
  int last_out_cycle;
  int aborts[$];

  // result in flight
  bit [63:0] out_beats[$];
  bit [7:0] out_users[$];
  bit out_lasts[$];
  int header_cycle;
  int stall_cycles;

  // packets as received, kept for the case figures
  bit keep_packets;
  osd_packet received[$];

  // register port in flight
  bit [11:0] aw_addr;
  bit [31:0] w_data;
  bit b_done;
  bit [11:0] ar_addr;
  int ar_cycle;

  // table port in flight
  bit [19:0] burst_addr;
  bit burst_bad;
  int burst_beat;
  bit burst_ok;
  bit b_axi_done;

  // counts for the test's summary
  int checked;
  int status_count[6];
  int resets;
  int sink_full_cycles;
  int both_full;
  int settings_at_first_beat;
  int last_perform;
  int aborts_took;
  int last_take;
  int last_header;
  int abort_points[7];
  int reset_points[7];
  int natural_duration = -1;
  int ready_drops;
  int chosen_count[3];
  int overflow_count;
  int deficient_count;
  int stalled_count;
  int least_slack = 1 << 30;
  string least_slack_job;
  int tie_count;
  int same_cycle_clears[4];
  int code_count[256];
  int last_write_cycle = -1;
  int beats_at_commit;

  // in-flight register checks, enabled by the tests that poll
  localparam int HISTORY = 64;
  bit watch;
  int quiet_reads;
  int irq_event_cycle[4];
  int quiet_from;
  int hist_cycle[HISTORY];
  int hist_epoch[HISTORY];
  bit [31:0] hist_status[HISTORY];
  int hist_count[HISTORY][4];
  bit [3:0] hist_irq_status[HISTORY];
  bit hist_irq[HISTORY];
  int polls;
  int poll_seen[9];
  int count_seen;
  int irq_checks;
  int irq_reports;
  bit polled_now;
  bit [11:0] polled_offset;
  bit [31:0] polled_data;

  // coverage samples
  int cov_status, cov_error, cov_lambda, cov_order, cov_list, cov_used, cov_deficiency;
  bit cov_overflow, cov_stalled;
  int cov_chosen;
  int cov_abort_point;
  int cov_reset_point;

  covergroup result_cg;
    status_cp: coverpoint cov_status { bins status[] = {[0:5]}; }
    error_cp: coverpoint cov_error {
      bins none = {0};
      bins job[] = {[1:4]};
      bins commit[] = {[16:23]};
    }
    lambda_cp: coverpoint cov_lambda { bins zero = {0}; bins mid = {[1:15]}; bins max = {16}; bins over = {[17:31]}; }
    order_cp: coverpoint cov_order { bins zero = {0}; bins one = {1}; bins mid = {[2:15]}; bins max = {16}; }
    list_cp: coverpoint cov_list { bins zero = {0}; bins low = {[1:31]}; bins high = {[32:C_MAX-1]}; bins max = {C_MAX}; }
    used_cp: coverpoint cov_used { bins zero = {0}; bins low = {[1:31]}; bins high = {[32:C_MAX-1]}; bins max = {C_MAX}; }
    deficiency_cp: coverpoint cov_deficiency { bins full = {0}; bins some = {[1:7]}; bins many = {[8:C_MAX]}; }
    overflow_cp: coverpoint cov_overflow;
    chosen_cp: coverpoint cov_chosen { bins osd0 = {0}; bins single = {1}; bins pair = {2}; }
    stalled_cp: coverpoint cov_stalled;
    status_stall: cross status_cp, stalled_cp;
  endgroup

  covergroup event_cg;
    abort_cp: coverpoint cov_abort_point {
      bins idle = {0};
      bins take = {1};
      bins core = {2};
      bins before_header = {3};
      bins result = {4};
      bins rejected = {5};
      bins buffered = {6};
    }
    reset_cp: coverpoint cov_reset_point {
      bins idle = {0};
      bins s_axis = {1};
      bins s_axi = {2};
      bins m_axis = {3};
      bins clear = {4};
      bins pass = {5};
      bins core = {6};
    }
  endgroup

  function new(virtual osd_ctl_if ctl, virtual osd_axil_if axil, virtual osd_axi_if axi,
               virtual osd_stream_if s_axis, virtual osd_stream_if m_axis);
    this.ctl = ctl;
    this.axil = axil;
    this.axi = axi;
    this.s_axis = s_axis;
    this.m_axis = m_axis;
    model = new();
    image = new();
    settings = new();
    result_cg = new();
    event_cg = new();
    cov_abort_point = -1;
    cov_reset_point = -1;
    reset_state();
  endfunction

  function void reset_state();
    state = TABLE_NONE;
    refused_flag = 0;
    committed = null;
    pending = null;
    table_n = 0;
    table_m = 0;
    table_e = 0;
    settings = new();
    irq_enable = 0;
    irq_status = 0;
    cnt_in = 0;
    cnt_out = 0;
    cnt_drained = 0;
    cnt_failed = 0;
    abort_took = 0;
    incoming = null;
    expected.delete();
    in_block = 0;
    last_out_cycle = -1;
    aborts.delete();
    out_beats.delete();
    out_users.delete();
    out_lasts.delete();
    header_cycle = -1;
    stall_cycles = 0;
    b_done = 0;
    b_axi_done = 0;
    burst_beat = -1;
    last_write_cycle = -1;
    foreach (irq_event_cycle[b]) irq_event_cycle[b] = -1;
    quiet_from = 0;
  endfunction

  function osd_table table_now();
    osd_table snapshot;
    if (state == TABLE_COMMITTED || state == TABLE_FAILED) snapshot = committed.copy();
    else snapshot = new();
    snapshot.state = state == TABLE_CHECKING ? TABLE_NONE : state;
    return snapshot;
  endfunction

  function bit table_free(int cycle);
    return in_block == 0 && last_out_cycle != cycle && state != TABLE_CHECKING;
  endfunction

  bit in_reset = 1;
  int last_cycle;

  function int reset_point();
    if (burst_beat >= 0) return 2;
    if (incoming != null) return 1;
    if (header_cycle >= 0) return 3;
    if (state == TABLE_CHECKING) return 5;
    if (in_block > 0) return 6;
    if (last_cycle < CLEAR_CYCLES) return 4;
    return 0;
  endfunction

  // one clock edge, events in the order the block sees them within a cycle
  function void sample();
    int cycle = ctl.cycle;
    if (!ctl.rst_n) begin
      if (!in_reset) begin
        cov_reset_point = reset_point();
        reset_points[cov_reset_point]++;
        event_cg.sample();
        resets++;
      end
      in_reset = 1;
      reset_state();
      return;
    end
    in_reset = 0;
    last_cycle = cycle;
    sample_axil(cycle);
    sample_s_axis(cycle);
    sample_s_axi(cycle);
    sample_m_axis(cycle);
    record(cycle);
    if (watch) check_irq(cycle);
    if (polled_now) check_polled(polled_offset, polled_data, cycle);
    polled_now = 0;
  endfunction

  function int take_of(osd_expect entry);
    int take = entry.last_in_cycle + 1;
    if (last_out_cycle >= 0 && last_out_cycle + 1 > take) take = last_out_cycle + 1;
    if (take < CLEAR_CYCLES) take = CLEAR_CYCLES;
    return take;
  endfunction

  // registers as the model holds them at the end of the cycle
  function void record(int cycle);
    int slot = cycle % HISTORY;
    bit ended = last_out_cycle == cycle;
    bit [31:0] status = 0;
    status[1:0] = in_block + ended;
    status[2] = ended || (expected.size() > 0 && take_of(expected[0]) <= cycle);
    status[3] = ended || header_cycle >= 0;
    status[4] = cycle < CLEAR_CYCLES;
    status[8] = abort_took;
    hist_cycle[slot] = cycle;
    hist_epoch[slot] = resets;
    hist_status[slot] = status;
    hist_count[slot][0] = cnt_in;
    hist_count[slot][1] = cnt_out;
    hist_count[slot][2] = cnt_drained;
    hist_count[slot][3] = cnt_failed;
    hist_irq_status[slot] = irq_status;
    hist_irq[slot] = |(irq_status & irq_enable);
  endfunction

  function bit known_at(int cycle);
    return cycle >= 0 && hist_cycle[cycle % HISTORY] == cycle && hist_epoch[cycle % HISTORY] == resets;
  endfunction

  // a flag set in cycle E shows in IRQ_STATUS in E+1 and on irq in E+2, and a clear is seen here a cycle late
  function void check_irq(int cycle);
    bit match = 0;
    bit any = 0;
    if (pending != null || state == TABLE_CHECKING || cycle < quiet_from + 4) return;
    for (int k = cycle - 3; k < cycle; k++)
      if (known_at(k)) begin
        any = 1;
        if (hist_irq[k % HISTORY] === ctl.irq) match = 1;
      end
    if (!any) return;
    irq_checks++;
    if (!match && irq_reports++ < 5)
      osd_log::error($sformatf("irq %b in cycle %0d, IRQ_STATUS and IRQ_ENABLE give %b %b %b over the three cycles before",
                               ctl.irq, cycle, hist_irq[(cycle - 3) % HISTORY], hist_irq[(cycle - 2) % HISTORY],
                               hist_irq[(cycle - 1) % HISTORY]));
  endfunction

  // the read may sample any cycle from its address handshake to its data, and each field is matched on its own
  // because the specification fixes no common sampling cycle for them
  function bit in_window(bit [11:0] offset, bit [31:0] data, bit [31:0] mask, int cycle);
    for (int k = ar_cycle - 1; k <= cycle; k++)
      if (known_at(k)) begin
        int slot = k % HISTORY;
        bit [31:0] want;
        case (offset)
          REG_STATUS: want = hist_status[slot];
          REG_IRQ_STATUS: want = hist_irq_status[slot];
          REG_CNT_JOBS_IN: want = hist_count[slot][0];
          REG_CNT_JOBS_OUT: want = hist_count[slot][1];
          REG_CNT_DRAINED: want = hist_count[slot][2];
          default: want = hist_count[slot][3];
        endcase
        if (((data ^ want) & mask) == 0) return 1;
      end
    return 0;
  endfunction

  function void check_polled(bit [11:0] offset, bit [31:0] data, int cycle);
    bit [31:0] masks[$];
    bit good = 1;
    if (!known_at(cycle)) return;
    case (offset)
      REG_STATUS: masks = '{32'h3, 32'h4, 32'h8, 32'h10, 32'h100, ~32'h11F};
      REG_IRQ_STATUS: masks = (pending != null || cycle < quiet_from + 4) ? '{32'h1, 32'h4, 32'h8, ~32'hF} :
                              '{32'h1, 32'h2, 32'h4, 32'h8, ~32'hF};
      default: masks = '{32'hFFFFFFFF};
    endcase
    foreach (masks[i]) if (!in_window(offset, data, masks[i], cycle)) good = 0;
    polls++;
    if (!good) begin
      string held = "";
      for (int k = ar_cycle - 1; k <= cycle; k++)
        if (known_at(k))
          held = {held, $sformatf(" %h", offset == REG_STATUS ? hist_status[k % HISTORY] :
                                          (offset == REG_IRQ_STATUS ? 32'(hist_irq_status[k % HISTORY]) : 32'd0))};
      osd_log::error($sformatf("s_axil read 0x%03h in flight: %h, not a value the model held from cycle %0d to %0d:%s",
                               offset, data, ar_cycle - 1, cycle, held));
      return;
    end
    if (offset == REG_STATUS)
      for (int b = 0; b < 9; b++) if (data[b]) poll_seen[b]++;
    if (offset != REG_STATUS && offset != REG_IRQ_STATUS && data != 0) count_seen++;
  endfunction

  function void sample_axil(int cycle);
    if (axil.awvalid && axil.awready) aw_addr = axil.awaddr;
    if (axil.wvalid && axil.wready) w_data = axil.wdata;
    if (axil.bvalid && !b_done) begin
      perform_write(cycle - 1, aw_addr, w_data, axil.bresp);
      b_done = 1;
    end
    if (axil.bvalid && axil.bready) b_done = 0;
    if (axil.arvalid && axil.arready) begin
      ar_addr = axil.araddr;
      ar_cycle = cycle;
    end
    if (axil.rvalid && axil.rready) check_read(ar_addr, axil.rdata, axil.rresp);
  endfunction

  static function bit mapped(bit [11:0] addr);
    bit [11:0] offset = {addr[11:2], 2'b00};
    return offset <= 12'h038 || (offset >= 12'h040 && offset <= 12'h04C) || offset == 12'h05C;
  endfunction

  function void perform_write(int cycle, bit [11:0] addr, bit [31:0] data, bit [1:0] resp);
    bit [11:0] offset = {addr[11:2], 2'b00};
    bit [1:0] want = mapped(addr) ? 2'b00 : 2'b10;
    last_perform = cycle;
    if (resp !== want) osd_log::error($sformatf("s_axil write 0x%03h: bresp %b, expected %b", addr, resp, want));
    case (offset)
      REG_TABLE_N: table_n = data[15:0];
      REG_TABLE_M: table_m = data[15:0];
      REG_TABLE_E: table_e = data[15:0];
      REG_SETTINGS: begin
        if (incoming != null && incoming.first_cycle == cycle) settings_at_first_beat++;
        settings.set_word(data);
      end
      REG_IRQ_ENABLE: irq_enable = data[3:0];
      REG_IRQ_STATUS:
        for (int b = 0; b < 4; b++)
          if (data[b]) begin
            if (irq_event_cycle[b] == cycle) same_cycle_clears[b]++;
            else irq_status[b] = 0;
          end
      REG_CNT_CLEAR: begin
        cnt_in = 0;
        cnt_out = 0;
        cnt_drained = 0;
        cnt_failed = 0;
      end
      REG_CONTROL: begin
        if (data[0]) request_commit(cycle);
        if (data[1]) begin
          aborts.push_back(cycle);
          abort_took = expected.size() > 0 && expected[0].result.status != ST_REJECTED &&
                       take_of(expected[0]) <= cycle && header_cycle < 0;
        end
      end
      default: ;
    endcase
  endfunction

  function void request_commit(int cycle);
    if (!table_free(cycle)) begin
      refused_flag = 1;
      irq_status[3] = 1;
      irq_event_cycle[3] = cycle;
      return;
    end
    refused_flag = 0;
    if (last_write_cycle == cycle) beats_at_commit++;
    pending = image.copy();
    pending.commit(table_n, table_m, table_e);
    state = TABLE_CHECKING;
    commit_cycle = cycle;
  endfunction

  // the test saw the state leave check pass running
  function void pass_ended(bit [31:0] table_status, bit [31:0] error_loc, int seen_cycle);
    int bound;
    if (pending == null) begin
      osd_log::error("check pass ended with no commit request seen");
      return;
    end
    if (table_status[1:0] !== pending.state[1:0] || table_status[23:16] !== pending.error_code[7:0] ||
        error_loc[15:0] !== pending.error_loc[15:0])
      osd_log::error($sformatf("commit N %0d M %0d E %0d: state %0d code 0x%02h loc %0d, expected state %0d code 0x%02h loc %0d",
                               pending.n, pending.m, pending.e, table_status[1:0], table_status[23:16], error_loc[15:0],
                               pending.state, pending.error_code, pending.error_loc));
    committed = pending;
    pending = null;
    state = committed.state;
    irq_status[1] = 1;
    quiet_from = seen_cycle;
  endfunction

  function int pass_bound();
    if (pending == null) return 0;
    if (pending.error_code inside {ERR_N_RANGE, ERR_M_RANGE, ERR_E_RANGE}) return 4;
    return 3 * pending.n + (pending.e + 3) / 4 + 16;
  endfunction

  function void check_read(bit [11:0] addr, bit [31:0] data, bit [1:0] resp);
    bit [11:0] offset = {addr[11:2], 2'b00};
    bit [31:0] want;
    bit known = 1;
    if (quiet_reads > 0) begin
      quiet_reads--;
      return;
    end
    if (!mapped(addr)) begin
      if (resp !== 2'b10 || data !== 0) osd_log::error($sformatf("s_axil read 0x%03h: %h resp %b, expected SLVERR", addr, data, resp));
      return;
    end
    if (resp !== 2'b00) osd_log::error($sformatf("s_axil read 0x%03h: resp %b", addr, resp));
    case (offset)
      REG_ID: want = 32'h4348564F;
      REG_VERSION: want = 32'h00010000;
      REG_BUILD0: want = {M_MAX[15:0], N_MAX[15:0]};
      REG_BUILD1: want = {LAMBDA_MAX[7:0], WEIGHT_MAX[7:0], E_MAX[15:0]};
      REG_BUILD2: want = {R_MAX[15:0], C_MAX[15:0]};
      REG_TABLE_N: want = table_n;
      REG_TABLE_M: want = table_m;
      REG_TABLE_E: want = table_e;
      REG_CONTROL, REG_CNT_CLEAR: want = 0;
      REG_SETTINGS: want = settings.word();
      REG_IRQ_ENABLE: want = irq_enable;
      REG_TABLE_STATUS: begin
        if (state == TABLE_CHECKING) begin
          known = 0;
          if (data[1:0] == TABLE_CHECKING) begin
            if (data[23:16] != 0) osd_log::error($sformatf("TABLE_STATUS %h: error code while the pass runs", data));
            if (ar_cycle > commit_cycle + pass_bound() + 1)
              osd_log::error($sformatf("check pass still running %0d cycles after the commit request, bound %0d",
                                       ar_cycle - commit_cycle, pass_bound()));
          end
        end else begin
          want = 0;
          want[1:0] = state;
          want[8] = refused_flag;
          want[23:16] = state == TABLE_NONE ? 8'h01 : (state == TABLE_FAILED ? committed.error_code[7:0] : 8'h00);
        end
      end
      REG_TABLE_ERR_LOC: begin
        known = state != TABLE_CHECKING;
        want = state == TABLE_FAILED ? committed.error_loc : 0;
      end
      REG_STATUS, REG_IRQ_STATUS, REG_CNT_JOBS_IN, REG_CNT_JOBS_OUT, REG_CNT_DRAINED, REG_CNT_FAILED: begin
        known = 0;
        if (watch) begin
          polled_offset = offset;
          polled_data = data;
          polled_now = 1;
        end
      end
      default: known = 0;
    endcase
    if (known && data !== want)
      osd_log::error($sformatf("s_axil read 0x%03h: %h, expected %h", addr, data, want));
  endfunction

  function void sample_s_axis(int cycle);
    if (incoming != null && !s_axis.tready && ready_drops++ < 5)
      osd_log::error($sformatf("s_axis_tready low within the packet of tag %0d in cycle %0d, %0d beats taken",
                               incoming.job.tag, cycle, incoming.job.beats.size()));
    if (!(s_axis.tvalid && s_axis.tready)) begin
      if (s_axis.tvalid && !s_axis.tready && incoming == null && in_block >= 2) both_full++;
      return;
    end
    if (incoming == null) begin
      incoming = new();
      incoming.job = new();
      incoming.job.tag = s_axis.tuser;
      incoming.job.settings = settings.copy();
      incoming.job.table_state = table_now();
      incoming.first_cycle = cycle;
      in_block++;
      cnt_in++;
      if (in_block > 2) osd_log::error($sformatf("third packet taken with two jobs in the block, cycle %0d", cycle));
    end
    incoming.job.beats.push_back(s_axis.tdata);
    incoming.job.users.push_back(s_axis.tuser);
    if (s_axis.tlast) begin
      incoming.last_in_cycle = cycle;
      incoming.result = model.run(incoming.job);
      incoming.tied = model.tied;
      if (incoming.result.status == ST_REJECTED) cnt_drained++;
      expected.push_back(incoming);
      incoming = null;
    end
  endfunction

  function void sample_s_axi(int cycle);
    if (axi.awvalid && axi.awready) begin
      burst_addr = {axi.awaddr[19:3], 3'b000};
      burst_bad = axi.awburst != 2'b01 || axi.awsize != 3'd3;
      burst_beat = 0;
      burst_ok = !burst_bad;
    end
    if (axi.wvalid && axi.wready) begin
      // the beat address counts on past the top of the port's range, where no region lies
      int addr = int'(burst_addr) + 8 * burst_beat;
      bit written = 0;
      if (burst_beat < 0) osd_log::error("s_axi beat accepted with no burst address");
      if (!burst_bad && table_free(cycle)) begin
        if (addr < 2 * N_MAX + 8) begin
          for (int i = 0; i < 4; i++) begin
            int entry = addr / 2 + i;
            for (int b = 0; b < 2; b++) if (axi.wstrb[2*i+b]) image.ptr[entry][8*b +: 8] = axi.wdata[16*i+8*b +: 8];
          end
          written = 1;
        end else if (addr >= 'h10000 && addr < 'h10000 + 2 * E_MAX) begin
          for (int i = 0; i < 4; i++) begin
            int entry = (addr - 'h10000) / 2 + i;
            for (int b = 0; b < 2; b++) if (axi.wstrb[2*i+b]) image.chk[entry][8*b +: 8] = axi.wdata[16*i+8*b +: 8];
          end
          written = 1;
        end
      end
      if (written) begin
        state = TABLE_NONE;
        last_write_cycle = cycle;
      end else burst_ok = 0;
      burst_beat++;
      if (axi.wlast) burst_beat = -2;
    end
    if (axi.bvalid && !b_axi_done) begin
      bit [1:0] want = burst_ok ? 2'b00 : 2'b10;
      if (axi.bresp !== want) osd_log::error($sformatf("s_axi bresp %b, expected %b", axi.bresp, want));
      b_axi_done = 1;
      burst_beat = -1;
    end
    if (axi.bvalid && axi.bready) b_axi_done = 0;
  endfunction

  function void sample_m_axis(int cycle);
    if (!m_axis.tvalid) return;
    if (header_cycle < 0) header_cycle = cycle;
    if (!m_axis.tready) begin
      stall_cycles++;
      return;
    end
    out_beats.push_back(m_axis.tdata);
    out_users.push_back(m_axis.tuser);
    out_lasts.push_back(m_axis.tlast);
    if (m_axis.tlast) begin
      if (keep_packets) begin
        osd_packet packet = new();
        packet.beats = out_beats;
        received.push_back(packet);
      end
      finish_result(cycle);
      out_beats.delete();
      out_users.delete();
      out_lasts.delete();
      header_cycle = -1;
      stall_cycles = 0;
    end
  endfunction

  function void finish_result(int cycle);
    osd_expect entry;
    osd_result want;
    int take, bound, elapsed, abort_at;
    string where;
    if (expected.size() == 0) begin
      osd_log::error($sformatf("result packet of tag %0d with no job", out_users[0]));
      return;
    end
    entry = expected.pop_front();
    want = entry.result;
    take = entry.last_in_cycle + 1;
    if (last_out_cycle >= 0 && last_out_cycle + 1 > take) take = last_out_cycle + 1;
    if (take < CLEAR_CYCLES) take = CLEAR_CYCLES;
    bound = want.bound;
    where = $sformatf("job tag %0d taken in cycle %0d", want.tag, take);

    // abort window
    abort_at = -1;
    if (want.status != ST_REJECTED)
      foreach (aborts[i])
        if (aborts[i] >= take && aborts[i] < header_cycle) begin
          abort_at = aborts[i];
          break;
        end
    while (aborts.size() > 0 && aborts[0] < header_cycle) begin
      int point = aborts[0];
      int natural_header = natural_duration >= 0 ? take + natural_duration : header_cycle;
      if (want.status == ST_REJECTED) cov_abort_point = 5;
      else if (point < take) cov_abort_point = point <= last_out_cycle ? 4 : (point >= entry.first_cycle ? 6 : 0);
      else if (point == take) cov_abort_point = 1;
      else if (point == natural_header - 1) cov_abort_point = 3;
      else cov_abort_point = 2;
      abort_points[cov_abort_point]++;
      event_cg.sample();
      if (point >= take && (expected.size() > 0 && expected[0].first_cycle <= point ||
                            incoming != null && incoming.first_cycle <= point)) begin
        cov_abort_point = 6;
        abort_points[6]++;
        event_cg.sample();
      end
      void'(aborts.pop_front());
    end
    last_take = take;
    last_header = header_cycle;
    if (abort_at >= 0) begin
      want = osd_model::aborted(want.tag);
      bound = abort_at + 17 - take;
      aborts_took++;
      if (header_cycle > abort_at + 16)
        osd_log::error($sformatf("%s: aborted in cycle %0d, header in cycle %0d", where, abort_at, header_cycle));
    end

    check_packet(want, entry, where);

    elapsed = cycle - take - stall_cycles;
    if (bound - elapsed < least_slack) begin
      least_slack = bound - elapsed;
      least_slack_job = $sformatf("%s, %0d of %0d cycles", where, elapsed, bound);
    end
    if (elapsed > bound)
      osd_log::error($sformatf("%s: result took %0d cycles, bound %0d (%s)", where, elapsed, bound, want.show()));
    if (header_cycle < take)
      osd_log::error($sformatf("%s: header presented in cycle %0d", where, header_cycle));

    in_block--;
    last_out_cycle = cycle;
    cnt_out++;
    irq_status[0] = 1;
    irq_event_cycle[0] = cycle;
    if (want.status != ST_SUCCESS) begin
      cnt_failed++;
      irq_status[2] = 1;
      irq_event_cycle[2] = cycle;
    end
    checked++;
    status_count[want.status]++;

    cov_status = want.status;
    cov_error = want.error_code;
    cov_lambda = entry.job.settings.lambda;
    cov_order = want.order;
    cov_list = want.list_length;
    cov_used = want.columns_used;
    cov_deficiency = model.deficiency;
    cov_overflow = want.columns_used < want.list_length;
    cov_chosen = want.candidate == 0 ? 0 : (want.candidate <= want.order ? 1 : 2);
    cov_stalled = stall_cycles > 0;
    result_cg.sample();
    if (want.status == ST_REJECTED) code_count[want.error_code]++;
    if (want.status == ST_SUCCESS) chosen_count[cov_chosen]++;
    if (want.status == ST_SUCCESS && entry.tied) tie_count++;
    if (cov_overflow) overflow_count++;
    if (want.status inside {ST_SUCCESS, ST_UNSOLVABLE} && cov_deficiency > 0) deficient_count++;
    if (cov_stalled) stalled_count++;
  endfunction

  function void check_packet(osd_result want, osd_expect entry, string where);
    osd_table t = entry.job.table_state;
    int beats = want.beats();
    if (out_beats.size() != beats) begin
      osd_log::error($sformatf("%s: %0d beats, expected %0d (%s, header %h %h)", where, out_beats.size(), beats,
                               want.show(), out_beats[0], out_beats.size() > 1 ? out_beats[1] : 64'd0));
      return;
    end
    foreach (out_beats[i]) begin
      if (out_users[i] !== want.tag) osd_log::error($sformatf("%s: beat %0d tuser %0d", where, i, out_users[i]));
      if (out_lasts[i] !== (i == beats - 1)) osd_log::error($sformatf("%s: beat %0d tlast %b", where, i, out_lasts[i]));
    end
    if (out_beats[0] !== want.header0() || out_beats[1] !== want.header1()) begin
      osd_log::error($sformatf("%s: header %h %h, expected %h %h (%s)", where, out_beats[0], out_beats[1],
                               want.header0(), want.header1(), want.show()));
      return;
    end
    if (!want.has_correction) return;
    for (int b = 0; b < want.correction.size(); b++)
      if (out_beats[2+b] !== want.correction[b])
        osd_log::error($sformatf("%s: correction beat %0d %h, expected %h", where, b, out_beats[2+b], want.correction[b]));

    // H e = s on success, e = h otherwise, on the packet as sent
    if (want.status == ST_SUCCESS) begin
      bit syndrome[] = new[t.m];
      for (int j = 0; j < t.n; j++)
        if (out_beats[2 + j/64][j%64])
          for (int k = t.ptr[j]; k < t.ptr[j+1]; k++) syndrome[t.chk[k]] ^= 1'b1;
      for (int c = 0; c < t.m; c++)
        if (syndrome[c] != entry.job.beats[c/64][c%64]) begin
          osd_log::error($sformatf("%s: H e differs from s at check %0d", where, c));
          break;
        end
    end else
      for (int b = 0; b < want.hard.size(); b++)
        if (out_beats[2+b] !== want.hard[b]) osd_log::error($sformatf("%s: correction beat %0d is not h", where, b));
  endfunction

  function void note_abort(int point);
    cov_abort_point = point;
    event_cg.sample();
  endfunction
endclass

class osd_env;
  virtual osd_ctl_if ctl;
  osd_knobs knobs;
  osd_axil_master axil;
  osd_axi_master axi;
  osd_stream_source source;
  osd_stream_sink sink;
  osd_scoreboard sb;
  int tag;
  int queued;

  function new(virtual osd_ctl_if ctl, virtual osd_axil_if axil_vif, virtual osd_axi_if axi_vif,
               virtual osd_stream_if s_vif, virtual osd_stream_if m_vif);
    this.ctl = ctl;
    knobs = new();
    axil = new(axil_vif, ctl, knobs);
    axi = new(axi_vif, ctl, knobs);
    source = new(s_vif, ctl, knobs);
    sink = new(m_vif, knobs);
    sb = new(ctl, axil_vif, axi_vif, s_vif, m_vif);
  endfunction

  function void idle();
    axil.idle();
    axi.idle();
    source.idle();
  endfunction

  task automatic start();
    fork
      source.run();
      sink.run();
      forever begin
        @(posedge ctl.clk);
        sb.sample();
      end
    join_none
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge ctl.clk);
  endtask

  task automatic write_reg(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    axil.write(addr, data, resp);
  endtask

  task automatic read_reg(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil.read(addr, data, resp);
  endtask

  // table regions in bursts of up to 64 beats, full strobes
  task automatic load_table(osd_table t, bit expect_ok = 1);
    bit [1:0] resp;
    int ptr_beats = (t.n + 1 + 3) / 4;
    int chk_beats = (t.e + 3) / 4;
    for (int start = 0; start < ptr_beats; start += 64) begin
      bit [63:0] data[$];
      bit [7:0] strb[$];
      for (int a = start; a < ptr_beats && a < start + 64; a++) begin
        data.push_back({t.ptr[4*a+3], t.ptr[4*a+2], t.ptr[4*a+1], t.ptr[4*a]});
        strb.push_back(8'hff);
      end
      axi.write(20'(8 * start), data, strb, resp);
      if (expect_ok && resp != 0) osd_log::error("pointer burst refused");
    end
    for (int start = 0; start < chk_beats; start += 64) begin
      bit [63:0] data[$];
      bit [7:0] strb[$];
      for (int a = start; a < chk_beats && a < start + 64; a++) begin
        data.push_back({t.chk[4*a+3], t.chk[4*a+2], t.chk[4*a+1], t.chk[4*a]});
        strb.push_back(8'hff);
      end
      axi.write(20'h10000 + 20'(8 * start), data, strb, resp);
      if (expect_ok && resp != 0) osd_log::error("check burst refused");
    end
  endtask

  // commit, wait for the pass to end, then check it against the model
  task automatic commit(int n, int m, int e);
    bit [31:0] status;
    bit [31:0] location;
    int guard = 0;
    write_reg(REG_TABLE_N, n);
    write_reg(REG_TABLE_M, m);
    write_reg(REG_TABLE_E, e);
    write_reg(REG_CONTROL, 32'h1);
    if (sb.pending == null) return;
    do begin
      read_reg(REG_TABLE_STATUS, status);
      guard++;
    end while (status[1:0] == TABLE_CHECKING && guard < 5000);
    if (guard >= 5000) osd_log::error("check pass never ended");
    read_reg(REG_TABLE_ERR_LOC, location);
    sb.pass_ended(status, location, ctl.cycle);
  endtask

  task automatic load_and_commit(osd_table t);
    load_table(t);
    commit(t.n, t.m, t.e);
  endtask

  task automatic set_settings(int threshold, int limit, int lambda);
    osd_settings s = new();
    s.threshold = threshold;
    s.column_limit = limit;
    s.lambda = lambda;
    write_reg(REG_SETTINGS, s.word());
  endtask

  function osd_job make_job(bit [63:0] beats[$]);
    osd_job job = new();
    job.tag = tag[7:0];
    tag++;
    job.beats = beats;
    foreach (beats[i]) job.users.push_back($urandom);
    return job;
  endfunction

  task automatic send(osd_job job);
    queued++;
    source.jobs.put(job);
  endtask

  // every job's result, or a time-out
  task automatic drain(int limit = 400000);
    int waited = 0;
    while ((source.sent < queued || sb.expected.size() > 0 || sb.incoming != null) && waited < limit) begin
      @(posedge ctl.clk);
      waited++;
    end
    if (waited >= limit)
      osd_log::error($sformatf("time-out with %0d results missing, %0d packets unsent", sb.expected.size(),
                               queued - source.sent));
    repeat (4) @(posedge ctl.clk);
  endtask

  task automatic check_counters();
    bit [31:0] value;
    read_reg(REG_CNT_JOBS_IN, value);
    if (value != sb.cnt_in) osd_log::error($sformatf("CNT_JOBS_IN %0d, expected %0d", value, sb.cnt_in));
    read_reg(REG_CNT_JOBS_OUT, value);
    if (value != sb.cnt_out) osd_log::error($sformatf("CNT_JOBS_OUT %0d, expected %0d", value, sb.cnt_out));
    read_reg(REG_CNT_DRAINED, value);
    if (value != sb.cnt_drained) osd_log::error($sformatf("CNT_DRAINED %0d, expected %0d", value, sb.cnt_drained));
    read_reg(REG_CNT_FAILED, value);
    if (value != sb.cnt_failed) osd_log::error($sformatf("CNT_FAILED %0d, expected %0d", value, sb.cnt_failed));
    read_reg(REG_IRQ_STATUS, value);
    if (value != sb.irq_status) osd_log::error($sformatf("IRQ_STATUS %h, expected %h", value, sb.irq_status));
    read_reg(REG_STATUS, value);
    if (value[4:0] != 0) osd_log::error($sformatf("STATUS %h while idle", value));
    if (ctl.irq !== |(sb.irq_status & sb.irq_enable))
      osd_log::error($sformatf("irq %b with IRQ_STATUS %h and IRQ_ENABLE %h", ctl.irq, sb.irq_status, sb.irq_enable));
  endtask
endclass
