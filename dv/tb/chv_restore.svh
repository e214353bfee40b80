localparam int SNAP_CS_W = LANES + (LANES / 4) * (2 * `CHV_MAG_W + `CHV_POS_W);
localparam int SNAP_POST_W = LANES * `CHV_POST_W;
localparam int LANE_MSG_W = LANES * `CHV_MSG_W;
localparam int LANE_Q_W = LANES * `CHV_Q_W;

// one sweep or parity-only pass as the design ran it, rows by index
class chv_pass_trace;
  int sweep;
  bit parity;
  bit restore;
  bit forced;
  bit traced;
  int force_var;
  int force_prior;
  int unsigned first_issue;
  int unsigned last_issue;
  int last_row;
  bit [SNAP_CS_W-1:0] read_cs[int];
  bit [SNAP_POST_W-1:0] read_post[int];
  bit [SNAP_CS_W-1:0] snap_cs[int];
  bit [SNAP_POST_W-1:0] snap_post[int];
  bit [LANE_MSG_W-1:0] r_old[int];
  logic [LANE_Q_W-1:0] q[int];
  bit [LANE_MSG_W-1:0] r_new[int];
  bit [LANES-1:0] hd_new[int];
endclass

class chv_job_trace;
  int tag;
  int sweeps;
  chv_pass_trace passes[$];
endclass

// the state of sweep k is what the next sweep or parity-only pass of the design reads, so
// that pass's rows stand for the capture that a later restore of base sweep k must reproduce
class chv_restore_check;
  static chv_job_trace jobs[$];
  static chv_job_trace current;
  static bit attached;

  static int trials;
  static int restores_seen;
  static int restores;
  static int rows;
  static int q_lanes;
  static int forced_lanes;
  static int windows;
  static real worst_window;

  static function void reset();
    jobs.delete();
    current = null;
  endfunction

  static function void job_started();
    current = new();
    current.tag = -1;
    current.sweeps = 0;
    jobs.push_back(current);
  endfunction

  static function void job_tag(int tag);
    if (current != null) current.tag = tag;
  endfunction

  // a row leaving RD, the first row of a sweep or pass opens its trace
  static function int row_read(int row, bit parity, bit restore, bit forced, int unsigned issue,
                               bit [LANE_MSG_W-1:0] r_old, bit [SNAP_CS_W-1:0] snap_cs,
                               bit [SNAP_POST_W-1:0] snap_post, int force_var, int force_prior);
    chv_pass_trace trace;
    if (restore && row == 0) restores_seen++;
    if (current == null) return -1;
    if (row == 0 || current.passes.size() == 0) begin
      bit after_pass = current.passes.size() != 0 && current.passes[$].parity;
      trace = new();
      trace.parity = parity;
      trace.restore = restore;
      trace.forced = 0;
      trace.traced = !parity && (restore || forced || after_pass);
      trace.first_issue = issue;
      trace.sweep = parity ? current.sweeps : current.sweeps + 1;
      if (!parity) current.sweeps++;
      current.passes.push_back(trace);
    end
    trace = current.passes[$];
    trace.last_issue = issue;
    trace.last_row = row;
    if (forced && !trace.forced) begin
      trace.forced = 1;
      trace.force_var = force_var;
      trace.force_prior = force_prior;
    end
    if (trace.traced) begin
      trace.r_old[row] = r_old;
      if (restore) begin
        trace.snap_cs[row] = snap_cs;
        trace.snap_post[row] = snap_post;
      end
    end
    return current.passes.size() - 1;
  endfunction

  static function void row_scanned(int index, int row, logic [LANE_Q_W-1:0] q);
    if (current == null || index < 0 || index >= current.passes.size()) return;
    if (current.passes[index].traced) current.passes[index].q[row] = q;
  endfunction

  static function void row_written(int index, int row, bit [SNAP_CS_W-1:0] cs, bit [SNAP_POST_W-1:0] post,
                                   bit [LANE_MSG_W-1:0] r_new);
    if (current == null || index < 0 || index >= current.passes.size()) return;
    current.passes[index].read_cs[row] = cs;
    current.passes[index].read_post[row] = post;
    if (current.passes[index].traced) current.passes[index].r_new[row] = r_new;
  endfunction

  static function void row_decided(int index, int row, bit [LANES-1:0] hd_new);
    if (current == null || index < 0 || index >= current.passes.size()) return;
    if (current.passes[index].traced) current.passes[index].hd_new[row] = hd_new;
  endfunction

  static function int lane_post(bit [SNAP_POST_W-1:0] post, int lane);
    return int'($signed(post[lane*`CHV_POST_W+:`CHV_POST_W]));
  endfunction

  static function int lane_message(bit [LANE_MSG_W-1:0] bus, int lane);
    return int'($signed(bus[lane*`CHV_MSG_W+:`CHV_MSG_W]));
  endfunction

  static function logic [`CHV_Q_W-1:0] lane_q_bits(logic [LANE_Q_W-1:0] bus, int lane);
    return bus[lane*`CHV_Q_W+:`CHV_Q_W];
  endfunction

  static function bit [2*`CHV_MAG_W+`CHV_POS_W-1:0] descriptor(bit [SNAP_CS_W-1:0] cs, int d);
    return cs[LANES+d*(2*`CHV_MAG_W+`CHV_POS_W)+:2*`CHV_MAG_W+`CHV_POS_W];
  endfunction

  // R_old of every active lane of a row, decoded from a check-state row
  static function void decode_r_old(chv_code code, int row, bit [SNAP_CS_W-1:0] cs, output int r_old[LANES]);
    foreach (r_old[lane]) r_old[lane] = 0;
    for (int d = 0; d < code.row_checks[row]; d++) begin
      bit [2*`CHV_MAG_W+`CHV_POS_W-1:0] field = descriptor(cs, d);
      int pos = field[`CHV_POS_W-1:0];
      int min2n = field[`CHV_POS_W+:`CHV_MAG_W];
      int min1n = field[`CHV_POS_W+`CHV_MAG_W+:`CHV_MAG_W];
      int start = code.desc_start[row * CPW + d];
      for (int j = 0; j < code.desc_weight[row * CPW + d]; j++) begin
        int magnitude = j == pos ? min2n : min1n;
        r_old[start + j] = cs[start + j] ? -magnitude : magnitude;
      end
    end
  endfunction

  // active lanes and valid descriptors only, first-occurrence lanes for posteriors
  static function string row_difference(chv_code code, int row, bit [SNAP_CS_W-1:0] cs_a,
                                        bit [SNAP_POST_W-1:0] post_a, bit [SNAP_CS_W-1:0] cs_b,
                                        bit [SNAP_POST_W-1:0] post_b, int skip_lane = -1);
    for (int lane = 0; lane < code.row_active[row]; lane++)
      if (cs_a[lane] != cs_b[lane]) return $sformatf("R sign of lane %0d is %0d, expected %0d", lane, cs_a[lane], cs_b[lane]);
    for (int d = 0; d < code.row_checks[row]; d++)
      if (descriptor(cs_a, d) != descriptor(cs_b, d))
        return $sformatf("descriptor %0d state is %h, expected %h", d, descriptor(cs_a, d), descriptor(cs_b, d));
    for (int lane = 0; lane < code.row_active[row]; lane++)
      if (code.first_occ[row * LANES + lane] && lane != skip_lane && lane_post(post_a, lane) != lane_post(post_b, lane))
        return $sformatf("posterior of lane %0d (variable %0d) is %0d, expected %0d", lane,
                         code.slot[row * LANES + lane], lane_post(post_a, lane), lane_post(post_b, lane));
    return "";
  endfunction

  // the capture against the model's own base state
  static function string model_difference(chv_code code, int row, bit [SNAP_CS_W-1:0] cs,
                                          bit [SNAP_POST_W-1:0] post, chv_snapshot base);
    for (int d = 0; d < code.row_checks[row]; d++) begin
      int c = code.desc_check[row * CPW + d];
      bit [2*`CHV_MAG_W+`CHV_POS_W-1:0] field = descriptor(cs, d);
      if (field[`CHV_POS_W-1:0] != base.pos[c] || field[`CHV_POS_W+:`CHV_MAG_W] != base.min2n[c] ||
          field[`CHV_POS_W+`CHV_MAG_W+:`CHV_MAG_W] != base.min1n[c])
        return $sformatf("check %0d state min1n %0d min2n %0d pos %0d, model %0d %0d %0d", c,
                         field[`CHV_POS_W+`CHV_MAG_W+:`CHV_MAG_W], field[`CHV_POS_W+:`CHV_MAG_W],
                         field[`CHV_POS_W-1:0], base.min1n[c], base.min2n[c], base.pos[c]);
    end
    for (int lane = 0; lane < code.row_active[row]; lane++) begin
      int v = code.slot[row * LANES + lane];
      if (cs[lane] != base.sign[row * LANES + lane])
        return $sformatf("R sign of lane %0d is %0d, model %0d", lane, cs[lane], base.sign[row * LANES + lane]);
      if (code.first_occ[row * LANES + lane] && lane_post(post, lane) != base.post[v])
        return $sformatf("posterior of variable %0d is %0d, model %0d", v, lane_post(post, lane), base.post[v]);
    end
    return "";
  endfunction

  static function void check(chv_code code, int prior[], chv_result want, int tag, string job_name);
    chv_job_trace job;
    chv_pass_trace trial_passes[$];
    int count;

    if (!attached) return;
    if (jobs.size() == 0) begin
      chv_log::error($sformatf("%s: the restore monitor saw no job start", job_name));
      return;
    end
    job = jobs.pop_front();
    if (job.tag != tag) chv_log::error($sformatf("%s: restore monitor job tag %0d, result tag %0d", job_name, job.tag, tag));
    if (code == null || want == null) return;

    foreach (job.passes[i]) if (job.passes[i].forced || job.passes[i].restore) trial_passes.push_back(job.passes[i]);
    count = trial_passes.size() < want.trial_var.size() ? trial_passes.size() : want.trial_var.size();
    if (trial_passes.size() < want.trial_var.size() && want.status != ST_ABORTED)
      chv_log::error($sformatf("%s: the design ran %0d trial first sweeps, the model %0d trials", job_name,
                               trial_passes.size(), want.trial_var.size()));
    for (int t = 0; t < count; t++) check_trial(code, prior, job, trial_passes[t], t, want, job_name);
  endfunction

  static function void check_trial(chv_code code, int prior[], chv_job_trace job, chv_pass_trace trial, int t,
                                   chv_result want, string job_name);
    chv_snapshot base = want.trial_base[t];
    int variable = want.trial_var[t];
    int base_sweep = base.sweep;
    string name = $sformatf("%s trial %0d (base sweep %0d, variable %0d)", job_name, t + 1, base_sweep, variable);
    chv_pass_trace capture = null;
    chv_pass_trace previous = null;
    int at = -1;
    int force_row = -1;
    int force_lane = -1;
    int errors = chv_log::errors;

    trials++;
    foreach (job.passes[i]) if (!job.passes[i].parity && job.passes[i].sweep == base_sweep) at = i;
    if (at >= 0 && at + 1 < job.passes.size() && !job.passes[at+1].restore) capture = job.passes[at+1];
    if (capture == null) begin
      chv_log::error($sformatf("%s: neither a sweep nor a pass read the state of the base sweep without a restore",
                               name));
      return;
    end
    if (!trial.restore) begin
      chv_pass_trace next = null;
      for (int i = at + 1; i < job.passes.size() && next == null; i++) if (!job.passes[i].parity) next = job.passes[i];
      if (trial != next)
        chv_log::error($sformatf("%s: the first sweep (sweep %0d) read the working state, which is not the base's",
                                 name, trial.sweep));
    end

    // forcing names the model's candidate and its prior
    if (!trial.forced) chv_log::error($sformatf("%s: restore sweep %0d without forcing", name, trial.sweep));
    if (trial.force_var != variable)
      chv_log::error($sformatf("%s: force_var %0d, expected %0d", name, trial.force_var, variable));
    if (chv_prior_value(trial.force_prior[5:0]) != prior[variable])
      chv_log::error($sformatf("%s: force_prior %0d, expected %0d", name, chv_prior_value(trial.force_prior[5:0]),
                               prior[variable]));
    for (int r = 0; r < code.w && force_row < 0; r++)
      for (int lane = 0; lane < code.row_active[r]; lane++)
        if (code.first_occ[r * LANES + lane] && code.slot[r * LANES + lane] == variable) begin
          force_row = r;
          force_lane = lane;
        end
    if (force_row < 0) chv_log::error($sformatf("%s: variable %0d has no first occurrence in the table", name, variable));

    for (int r = 0; r < code.w; r++) begin
      string difference;
      int r_old[LANES];
      if (!capture.read_cs.exists(r) || !trial.read_cs.exists(r) || !trial.r_old.exists(r) || !trial.q.exists(r) ||
          !trial.hd_new.exists(r) || (trial.restore && !trial.snap_cs.exists(r))) begin
        chv_log::error($sformatf("%s: row %0d of the capture or of the first sweep was not seen", name, r));
        return;
      end
      rows++;

      difference = model_difference(code, r, capture.read_cs[r], capture.read_post[r], base);
      if (difference != "")
        chv_log::error($sformatf("%s: row %0d read by sweep %0d differs from the model's base state, %s", name, r,
                                 capture.sweep, difference));
      if (trial.restore) begin
        difference = row_difference(code, r, trial.snap_cs[r], trial.snap_post[r], capture.read_cs[r],
                                    capture.read_post[r]);
        if (difference != "")
          chv_log::error($sformatf("%s: restored row %0d differs from the capture in sweep %0d, %s", name, r,
                                   capture.sweep, difference));
      end
      difference = row_difference(code, r, trial.read_cs[r], trial.read_post[r], capture.read_cs[r],
                                  capture.read_post[r]);
      if (difference != "")
        chv_log::error($sformatf("%s: row %0d as sweep %0d read it differs from the capture in sweep %0d, %s", name,
                                 r, trial.sweep, capture.sweep, difference));

      // Q from the base state, forced at the candidate's first occurrence
      decode_r_old(code, r, capture.read_cs[r], r_old);
      for (int lane = 0; lane < code.row_active[r]; lane++) begin
        int expected;
        int base_post;
        bit forced;
        logic [`CHV_Q_W-1:0] q;
        bit hd_new;
        if (lane_message(trial.r_old[r], lane) != r_old[lane])
          chv_log::error($sformatf("%s: row %0d lane %0d R_old %0d, expected %0d from the base", name, r, lane,
                                   lane_message(trial.r_old[r], lane), r_old[lane]));
        if (!code.first_occ[r * LANES + lane]) continue;
        forced = r == force_row && lane == force_lane;
        base_post = lane_post(capture.read_post[r], lane);
        if (forced) base_post = chv_forced_post(base_post, prior[variable]);

        // Q is not saturated, so it is compared at full width
        expected = base_post - r_old[lane];
        q = lane_q_bits(trial.q[r], lane);
        q_lanes++;
        if (forced) forced_lanes++;
        if ($isunknown(q))
          chv_log::error($sformatf("%s: row %0d lane %0d%s Q is unknown (%b), expected %0d", name, r, lane,
                                   forced ? " (forced)" : "", q, expected));
        else if (q != `CHV_Q_W'(expected))
          chv_log::error($sformatf("%s: row %0d lane %0d%s Q %0d, expected %0d", name, r, lane,
                                   forced ? " (forced)" : "", int'($signed(q)), expected));
        hd_new = chv_sat8(expected + lane_message(trial.r_new[r], lane)) < 0;
        if (trial.hd_new[r][lane] != hd_new)
          chv_log::error($sformatf("%s: row %0d lane %0d%s hard decision after the update %0d, expected %0d", name, r,
                                   lane, forced ? " (forced)" : "", trial.hd_new[r][lane], hd_new));
      end
    end
    if (trial.restore) restores++;

    // restore window against IC
    // the bound charges the cycles strictly between the two issues, because
    // the issue of the last row already belongs to its sweep's own IC
    foreach (job.passes[i]) begin
      if (job.passes[i] == trial) break;
      if (!job.passes[i].parity) previous = job.passes[i];
    end
    if (previous != null) begin
      int unsigned window = trial.first_issue - previous.last_issue - 1;
      windows++;
      if (real'(window) / real'(code.ic()) > worst_window) worst_window = real'(window) / real'(code.ic());
      if (window > code.ic())
        chv_log::error($sformatf("%s: %0d cycles between the last row of sweep %0d and the first row of sweep %0d, IC %0d",
                                 name, window, previous.sweep, trial.sweep, code.ic()));
    end
  endfunction

  static function void report();
`ifdef CHV_NETLIST
    // the monitor binds to unit signals, which a flat netlist no longer has
    $display("restore checks not run on a netlist");
    return;
`endif
    if (!attached) begin
      chv_log::error("the restore monitor is not bound");
      return;
    end
    $display("restore checks: %0d trials, %0d restores run, %0d restores and %0d rows compared, %0d Q lanes (%0d forced), %0d windows, worst window %0.3f of IC",
             trials, restores_seen, restores, rows, q_lanes, forced_lanes, windows, worst_window);
    if (restores_seen != 0 && rows == 0)
      chv_log::error($sformatf("the design ran %0d restores, but the restore check compared no row", restores_seen));
  endfunction
endclass
