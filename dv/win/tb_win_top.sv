`default_nettype none
`timescale 1ns / 1ps

module tb_win_top;
  import chv_win_tb_pkg::*;

  logic clk = 0;
  always #8 clk = ~clk;

  win_ctl_if ctl (clk);
  win_axil_if axil (clk);
  win_dec_if dec (clk);
  win_stream_if round (clk);
  win_stream_if synd (clk);
  win_stream_if res (clk);
  win_stream_if commit (clk);

  wire [3:0] dec_wstrb;
  assign dec.wstrb = dec_wstrb;

  chv_win_top dut (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_bresp(axil.bresp),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_araddr(axil.araddr),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .s_axis_round_tdata(round.tdata),
      .s_axis_round_tuser(round.tuser[0]),
      .s_axis_round_tlast(round.tlast),
      .s_axis_round_tvalid(round.tvalid),
      .s_axis_round_tready(round.tready),
      .m_axil_awaddr(dec.awaddr),
      .m_axil_awvalid(dec.awvalid),
      .m_axil_awready(dec.awready),
      .m_axil_wdata(dec.wdata),
      .m_axil_wstrb(dec_wstrb),
      .m_axil_wvalid(dec.wvalid),
      .m_axil_wready(dec.wready),
      .m_axil_bresp(dec.bresp),
      .m_axil_bvalid(dec.bvalid),
      .m_axil_bready(dec.bready),
      .m_axis_synd_tdata(synd.tdata),
      .m_axis_synd_tuser(synd.tuser),
      .m_axis_synd_tlast(synd.tlast),
      .m_axis_synd_tvalid(synd.tvalid),
      .m_axis_synd_tready(synd.tready),
      .s_axis_res_tdata(res.tdata),
      .s_axis_res_tuser(res.tuser[7:0]),
      .s_axis_res_tlast(res.tlast),
      .s_axis_res_tvalid(res.tvalid),
      .s_axis_res_tready(res.tready),
      .m_axis_commit_tdata(commit.tdata),
      .m_axis_commit_tlast(commit.tlast),
      .m_axis_commit_tvalid(commit.tvalid),
      .m_axis_commit_tready(commit.tready),
      .irq(ctl.irq)
  );

  // cycle number from the first cycle out of reset
  initial begin
    ctl.cycle = 0;
    ctl.resets = 0;
  end

  logic was_running = 1;

  always @(posedge clk) begin
    ctl.cycle <= ctl.rst_n ? ctl.cycle + 1 : 0;
    was_running <= ctl.rst_n;
  end

  // counted at the assertion edge, so a driver that starts at the release edge sees the new count
  always @(negedge ctl.rst_n) ctl.resets <= ctl.resets + 1;

  // quiet outputs in reset and cycle 0, known outputs after
  wire [11:0] handshakes = {axil.awready, axil.wready, axil.arready, axil.bvalid, axil.rvalid, round.tready,
                            dec.awvalid, dec.wvalid, dec.bready, synd.tvalid, res.tready, commit.tvalid};
  int unknown_reports;

  always @(posedge clk) begin
    if ((!ctl.rst_n && !was_running || ctl.rst_n && ctl.cycle == 0) && {handshakes, ctl.irq} !== 13'd0)
      win_log::error($sformatf("ready, valid or irq %b in reset or cycle 0", {handshakes, ctl.irq}));
    if (ctl.rst_n && unknown_reports < 5 &&
        ($isunknown({handshakes, ctl.irq}) || (axil.bvalid === 1'b1 && $isunknown(axil.bresp)) ||
         (axil.rvalid === 1'b1 && $isunknown({axil.rdata, axil.rresp})) ||
         (dec.awvalid === 1'b1 && $isunknown(dec.awaddr)) || (dec.wvalid === 1'b1 && $isunknown({dec.wdata, dec.wstrb})) ||
         (synd.tvalid === 1'b1 && $isunknown({synd.tdata, synd.tuser, synd.tlast})) ||
         (commit.tvalid === 1'b1 && $isunknown({commit.tdata, commit.tlast})))) begin
      unknown_reports++;
      win_log::error($sformatf("unknown output in cycle %0d: ready and valid %b irq %b", ctl.cycle, handshakes, ctl.irq));
    end
  end

  win_env env;
  win_tests tests;
  win_model_check check;

  initial begin
    string name;
    int seed;
    int timeout_cycles;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    ctl.rst_n = 0;
    env = new(ctl, axil, dec, round, synd, res, commit);
    tests = new(env, ctl);
    env.idle();
    commit.tready = 0;
    env.start();
    if (!$value$plusargs("TIMEOUT=%d", timeout_cycles)) timeout_cycles = 6000000;
    fork
      begin
        repeat (timeout_cycles) @(posedge clk);
        win_log::error($sformatf("time-out after %0d cycles: state %0d phase %0d, %0d writes, %0d syndrome and %0d commit packets expected",
                                 timeout_cycles, env.sb.model.state, env.sb.model.phase, env.sb.model.writes.size(),
                                 env.sb.model.synd.size(), env.sb.model.commits.size()));
        $display("TEST FAILED %s", name);
        $fatal(1, "time-out");
      end
    join_none
    if (name == "model_selftest") begin
      check = new();
      check.run();
      finish_test(name);
    end
    repeat (4) @(posedge clk);
    env.idle();
    ctl.rst_n <= 1;
    tests.first_cycle_access();
    win_log::info($sformatf("test %s, seed %0d, build %s", name, seed, BUILD));
    case (name)
      "model_selftest": ;
      "smoke": tests.smoke();
      "truth": tests.truth(6);
      "random", "random_regress": tests.random_streams(8);
      "wm1": tests.wm1();
      "wm2": tests.wm2();
      "wm3": tests.wm3();
      "wm4": tests.wm4();
      "wm5": tests.wm5();
      "bad_rounds": tests.bad_rounds();
      "final_window": tests.final_window();
      "rounds_outside": tests.rounds_outside();
      "start_refused": tests.start_refused();
      "all_zero": tests.all_zero();
      "stop_phases": tests.stop_phases();
      "stop_result": tests.stop_result();
      "writes_running": tests.writes_running();
      "resets": tests.resets();
      "registers": tests.registers();
      "early_result": tests.early_result();
      "stop_final": tests.stop_final();
      "stop_at_final": tests.stop_at_final();
      "stale_behind_result": tests.stale_behind_result();
      default: win_log::error($sformatf("unknown test %s", name));
    endcase
    finish_test(name);
  end

  task automatic finish_test(string name);
    win_model model = env.sb.model;
    if (name == "model_selftest") model = check.model;
    else begin
      env.responder.drain_all = 1;
      env.wait_end(200000);
      // packets of dead jobs left presented are taken now
      for (int k = 0; k < 20000 && model.synd.size() > 0; k++) @(posedge clk);
      repeat (4) @(posedge clk);
    end
    if (model.writes.size() != 0 || model.synd.size() != 0 || model.commits.size() != 0 || model.round_open ||
        model.res_open)
      win_log::error($sformatf("left at the end: %0d writes, %0d syndrome packets, %0d commit packets, round open %b, result open %b",
                               model.writes.size(), model.synd.size(), model.commits.size(), model.round_open,
                               model.res_open));
    if (env.sb.commit_packets == 0 && name != "model_selftest") win_log::error("no commit packet checked");
    if (env.sb.bound_checked != model.windows_done && name != "model_selftest")
      win_log::error($sformatf("%0d of %0d windows checked against the cycle bound", env.sb.bound_checked,
                               model.windows_done));
    win_log::info($sformatf("%0d streams, %0d windows committed (causes %0d %0d %0d %0d %0d %0d), %0d stops, %0d syndrome and %0d commit packets, %0d register writes and %0d reads checked, %0d irq cycles checked",
                            tests.streams, model.windows_done, model.causes[0], model.causes[1], model.causes[2],
                            model.causes[3], model.causes[4], model.causes[5], model.stops, env.sb.synd_packets,
                            env.sb.commit_packets, env.sb.writes_checked, env.sb.reads_checked, env.sb.irq_checks));
    win_log::info($sformatf("%0d windows checked against the cycle bound, least slack %0d (window %0d); decoder side: %0d submits, %0d aborts, %0d stray packets, %0d results",
                            env.sb.bound_checked, env.sb.least_slack, env.sb.least_slack_window, env.responder.submits,
                            env.responder.aborts, env.responder.strays, env.responder.sent_results));
    win_log::info($sformatf("coverage: windows %0.1f %%, streams %0.1f %%, events %0.1f %%, decoder answers %0.1f %%",
                            env.sb.window_cg.get_coverage(), env.sb.stream_cg.get_coverage(),
                            env.sb.event_cg.get_coverage(), env.responder.mode_cg.get_coverage()));
    foreach (env.responder.jobs_by_mode[k]) if (env.responder.jobs_by_mode[k] > 0) env.sb.hit($sformatf("mode:%0d", k));
    begin
      string line = "bins hit:";
      foreach (env.sb.hits[key]) line = {line, " ", key};
      win_log::info(line);
    end
    if (win_log::errors == 0) begin
      $display("TEST PASSED %s", name);
      $finish;
    end else begin
      $display("TEST FAILED %s with %0d errors", name, win_log::errors);
      $fatal(1, "%0d errors", win_log::errors);
    end
  endtask
endmodule

`default_nettype wire
