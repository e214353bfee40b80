class chv_directed_commit extends chv_directed_ports;
  bit [7:0] packet_tags[$];
  int packet_beats[$];

  function new(chv_env env);
    super.new(env);
  endfunction

  static task run(chv_env env, string test);
    chv_directed_commit tests = new(env);
    tests.name = test;
    case (test)
      "commit_refused_length": tests.commit_refused_length();
      default: chv_log::error($sformatf("unknown commit test %s", test));
    endcase
  endtask

  // beats of every result packet, counted on the port
  task automatic record_packets();
    int count = 0;
    forever begin
      @(posedge env.ctl.clk);
      if (!env.ctl.rst_n) count = 0;
      else if (env.rvif.tvalid && env.rvif.tready) begin
        count++;
        if (env.rvif.tlast) begin
          packet_tags.push_back(env.rvif.tuser);
          packet_beats.push_back(count);
          count = 0;
        end
      end
    end
  endtask

  // the model must give the job a correction of exactly ceil(n / 64) beats
  function automatic void expect_length(chv_expect exp, int n, ref int want_beats[bit [7:0]]);
    chv_model model = new(exp.code);
    chv_result want = model.decode(exp.job, exp.prior, exp.synd);
    if (!want.has_corr || want.corr.size() != (n + 63) / 64)
      chv_log::error($sformatf("tag %0d: the model gives correction %0d of %0d beats, expected %0d beats", exp.job.tag,
                               want.has_corr, want.corr.size(), (n + 63) / 64));
    want_beats[exp.job.tag] = 2 + want.corr.size();
  endfunction

  task automatic submit_with(chv_job job, bit s[], output chv_expect exp);
    env.submit(job, exp);
    env.send_syndrome(exp, s);
  endtask

  task automatic poll_status(bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] status;
    int polls = 0;
    do begin
      env.reg_read(`CHV_REG_STATUS, status);
      polls++;
    end while ((status & mask) != value && polls < 5000);
    if ((status & mask) != value) chv_log::error($sformatf("%s: STATUS %08h never matched %08h", what, status, value));
  endtask

  // The refused interrupt is cleared first, so that only the request that follows can set it.
  task automatic before_refusal(string what, output bit [31:0] refused);
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h1f);
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h8, 32'h0, {what, ": refused interrupt bit before the request"});
    if (env.ctl.irq) chv_log::error($sformatf("%s: irq high before the request", what));
    env.reg_read(`CHV_REG_CNT_REFUSED, refused);
  endtask

  // A request of another code that the block must refuse. During a check pass the state may
  // have moved on by the time it is read, so only the refused bit and the error code are checked.
  task automatic refused_commit(int n, int m, int w, bit in_pass, bit [31:0] refused, string what);
    bit [31:0] mask = in_pass ? 32'h00ff0100 : 32'h00ff0103;
    env.reg_write(`CHV_REG_CODE_N, n);
    if (!in_pass) env.reg_write(`CHV_REG_CODE_M, m);
    env.reg_write(`CHV_REG_CODE_COMMIT, w);
    env.expect_reg(`CHV_REG_CODE_STATUS, mask, 32'h00000102 & mask, what);
    env.expect_reg(`CHV_REG_CNT_REFUSED, 32'hffffffff, refused + 1, {what, ": CNT_REFUSED"});
    env.expect_reg(`CHV_REG_IRQ_STATUS, 32'h8, 32'h8, {what, ": refused interrupt bit"});
    if (!env.ctl.irq) chv_log::error($sformatf("%s: irq low with the refused bit enabled", what));
    env.expect_reg(`CHV_REG_CODE_N, 32'h1fff, n, {what, ": CODE_N"});
  endtask

  task automatic refused_in_flight(int n, int m, int w, string what);
    bit [31:0] refused;
    before_refusal(what, refused);
    refused_commit(n, m, w, 0, refused, what);
  endtask

  // jobs in flight across refused commits keep the committed N
  task automatic commit_refused_length();
    chv_code_gen gen = small_gen();
    chv_prior_gen pgen = new();
    chv_code first;
    chv_code second;
    chv_expect exp;
    chv_expect flight[3];
    bit s[];
    bit [63:0] row[$];
    int prior[];
    int want_beats[bit [7:0]];
    int base;
    int n0;
    int n1;
    int n2;

    fork
      record_packets();
    join_none

    // committed code of N0 and a second code of N0 + 64
    n0 = chv_code_gen::pick(65, 190);
    n1 = n0 + 64;
    n2 = n1 + 64;
    gen.n = n0;
    gen.m = chv_code_gen::pick(24, 48);
    first = gen.build();
    gen.n = n1;
    gen.m = chv_code_gen::pick(24, 48);
    second = gen.build();
    env.load_table(first);
    env.commit(first);
    if (env.code != first) chv_log::error("first table was refused by the check pass");
    for (int b = 0; b < 2; b++) begin
      void'(pgen.randomize());
      pgen.build(n0, prior);
      env.load_priors(b, prior);
    end
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h1 << `CHV_IRQ_REFUSED);
    chv_log::info($sformatf("N %0d M %0d W %0d, then N %0d M %0d W %0d", first.n, first.m, first.w, second.n,
                            second.m, second.w));

    // one job decoding and two queued
    base = env.results;
    begin
      chv_job job = long_job(8'hc0, s, 40);
      submit_with(job, s, flight[0]);
      plain_submit(8'hc1, flight[1], s);
      env.send_syndrome(flight[1], s);
      job = long_job(8'hc2, s, 40);
      submit_with(job, s, flight[2]);
    end
    foreach (flight[i]) expect_length(flight[i], n0, want_beats);
    poll_status(32'ha7, 32'ha2, "first job decoding, two queued");
    row.push_back(second.row_beat(0, 0));
    mem_write(chv_code::row_addr(0), row, 2'b10, "table write while jobs are queued");
    refused_in_flight(n1, second.m, second.w, "commit request while jobs are queued");
    env.expect_reg(`CHV_REG_STATUS, 32'h87, 32'h82, "queue after the refused commit");
    if (env.results != base) chv_log::error("a result ended before the first refused commit was checked");

    // last job alone and decoding
    wait (env.results == base + 2);
    refused_in_flight(n1, second.m, second.w, "commit request while the last job decodes");
    env.expect_reg(`CHV_REG_STATUS, 32'ha7, 32'ha0, "last job decoding after the refused commit");
    if (env.results != base + 2) chv_log::error("the last job ended before its refused commit was checked");

    // last job with its result held on m_axis
    do @(negedge env.ctl.clk);
    while (!(env.beats.size() > 0 && env.beat_tags[0] == 8'hc2) && env.results == base + 2);
    env.knobs.sink_stall_pct = 100;
    refused_in_flight(n1, second.m, second.w, "commit request while a result is sent");
    env.expect_reg(`CHV_REG_STATUS, 32'hc0, 32'hc0, "result held after the refused commit");
    if (env.results != base + 2) chv_log::error("the held result ended before its refused commit was checked");
    env.knobs.sink_stall_pct = 0;
    env.drain();

    // N0 is still committed
    expect_code_state(2'd2, 0, "after the refused commits");
    env.expect_reg(`CHV_REG_CODE_STATUS, 32'h100, 32'h100, "refused bit kept until an accepted commit");
    plain_run(8'hc3, exp);
    expect_length(exp, n0, want_beats);
    env.drain();

    // the second code committed, then a request refused during a check pass
    env.load_table(second);
    env.commit(second);
    if (env.code != second) chv_log::error("second table was refused by the check pass");
    env.expect_reg(`CHV_REG_CODE_STATUS, 32'h100, 32'h0, "refused bit after an accepted commit");
    for (int b = 0; b < 2; b++) begin
      void'(pgen.randomize());
      pgen.build(n1, prior);
      env.load_priors(b, prior);
    end
    plain_run(8'hc4, exp);
    expect_length(exp, n1, want_beats);
    env.drain();
    begin
      bit [31:0] refused;
      before_refusal("commit request during the check pass", refused);
      env.reg_write(`CHV_REG_CODE_COMMIT, second.w);
      refused_commit(n2, second.m, second.w, 1, refused, "commit request during the check pass");
    end
    accept_commit(second);
    env.expect_reg(`CHV_REG_CODE_STATUS, 32'h100, 32'h100, "refused bit after the pass");
    plain_run(8'hc5, exp);
    expect_length(exp, n1, want_beats);
    env.drain();

    // lengths on the port
    foreach (want_beats[tag]) begin
      int index[$] = packet_tags.find_index() with (item == tag);
      if (index.size() != 1)
        chv_log::error($sformatf("tag %0d: %0d result packets seen", tag, index.size()));
      else if (packet_beats[index[0]] != want_beats[tag])
        chv_log::error($sformatf("tag %0d: result packet of %0d beats, the model gives %0d", tag,
                                 packet_beats[index[0]], want_beats[tag]));
    end
    if (want_beats.size() != 6) chv_log::error($sformatf("%0d jobs checked, expected 6", want_beats.size()));
    env.reg_write(`CHV_REG_IRQ_ENABLE, 32'h0);
    env.reg_write(`CHV_REG_IRQ_STATUS, 32'h1f);
  endtask
endclass
