`timescale 1ns / 1ps
`default_nettype none

module tb_top;
  import chv_tb_pkg::*;

  logic clk = 0;
  always #8 clk = ~clk;

  chv_ctl_if ctl (clk);
  chv_axil_if axil (clk);
  chv_axi_if axi (clk);
  chv_synd_if synd (clk);
  chv_result_if result (clk);

  bit request_reset;

  chv_top dut (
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
      .s_axi_awid(axi.awid),
      .s_axi_awaddr(axi.awaddr),
      .s_axi_awlen(axi.awlen),
      .s_axi_awsize(axi.awsize),
      .s_axi_awburst(axi.awburst),
      .s_axi_awvalid(axi.awvalid),
      .s_axi_awready(axi.awready),
      .s_axi_wdata(axi.wdata),
      .s_axi_wstrb(axi.wstrb),
      .s_axi_wlast(axi.wlast),
      .s_axi_wvalid(axi.wvalid),
      .s_axi_wready(axi.wready),
      .s_axi_bid(axi.bid),
      .s_axi_bresp(axi.bresp),
      .s_axi_bvalid(axi.bvalid),
      .s_axi_bready(axi.bready),
      .s_axi_arid(axi.arid),
      .s_axi_araddr(axi.araddr),
      .s_axi_arlen(axi.arlen),
      .s_axi_arsize(axi.arsize),
      .s_axi_arburst(axi.arburst),
      .s_axi_arvalid(axi.arvalid),
      .s_axi_arready(axi.arready),
      .s_axi_rid(axi.rid),
      .s_axi_rdata(axi.rdata),
      .s_axi_rresp(axi.rresp),
      .s_axi_rlast(axi.rlast),
      .s_axi_rvalid(axi.rvalid),
      .s_axi_rready(axi.rready),
      .s_axis_tdata(synd.tdata),
      .s_axis_tuser(synd.tuser),
      .s_axis_tlast(synd.tlast),
      .s_axis_tvalid(synd.tvalid),
      .s_axis_tready(synd.tready),
      .m_axis_tdata(result.tdata),
      .m_axis_tuser(result.tuser),
      .m_axis_tlast(result.tlast),
      .m_axis_tvalid(result.tvalid),
      .m_axis_tready(result.tready),
      .irq(ctl.irq)
  );

  // cycle and backpressure counts for the cycle bound
  initial begin
    ctl.cycle = 0;
    ctl.stalls = 0;
  end

  always @(posedge clk) begin
    ctl.cycle <= ctl.cycle + 1;
    if (ctl.rst_n && result.tvalid && !result.tready) ctl.stalls <= ctl.stalls + 1;
  end

  chv_env env;
  chv_directed_ports tests;

  task automatic apply_reset(int cycles);
    @(posedge clk);
    ctl.rst_n <= 0;
    env.idle();
    repeat (cycles) @(posedge clk);
    ctl.rst_n <= 1;
  endtask

  // mid-traffic reset on request of the test
  initial begin
    forever begin
      wait (request_reset == 1);
      apply_reset(chv_code_gen::pick(1, 20));
      request_reset = 0;
    end
  end

  task automatic run_test(string name);
    string case_name;
    string labels;
    int max_jobs;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "bb72_r2";
    if (!$value$plusargs("LABELS=%s", labels)) labels = "p010";
    if (!$value$plusargs("MAX_JOBS=%d", max_jobs)) max_jobs = 500;
    case (name)
      "model_selftest": chv_selftest::run(100);
      "smoke": tests.smoke();
      "zero_syndrome": tests.zero_syndrome();
      "saturated_erasures": tests.saturated_erasures();
      "backpressure": tests.backpressure();
      "back_to_back": tests.back_to_back();
      "layer_hazard": tests.layer_hazard();
      "late_flip_r1": tests.late_flip(0);
      "late_flip_r2": tests.late_flip(1);
      "window_r10": tests.window_r10(case_name, labels);
      "random_plain": tests.random_plain();
      "abort_decoding": tests.abort_decoding();
      "search_random": tests.search_random();
      "plain_and_search": tests.plain_and_search();
      "cases_plain": tests.cases_plain(case_name, labels, max_jobs);
      "cases_search": chv_tests_search::run(env, case_name, labels, max_jobs);
      "reset_traffic": tests.reset_traffic(request_reset);
      "errors_basic": tests.errors_basic();
      "search_oscillator": tests.search_oscillator();
      "search_out_of_image": tests.search_out_of_image();
      "search_r2": tests.search_r2();
      "search_r3": tests.search_r3();
      "search_reset_restore": tests.search_reset_restore();
      "abort_waiting": tests.abort_waiting();
      "abort_race": tests.abort_race();
      "abort_running": tests.abort_running();
      "synd_missing": tests.synd_missing();
      "synd_timeout": tests.synd_timeout();
      "synd_timeout_held": tests.synd_timeout_held();
      "synd_timeout_change": tests.synd_timeout_change();
      "synd_bitcount": tests.synd_bitcount();
      "packet_early": tests.packet_early();
      "commit_rules": tests.commit_rules();
      "commit_refused_length": chv_directed_commit::run(env, name);
      "axi_bursts": tests.axi_bursts();
      "queue_full": tests.queue_full();
      "settings_errors": tests.settings_errors();
      "worst_packing": tests.worst_packing();
      "reset_ports": tests.reset_ports();
      "register_map": tests.register_map();
      "exact_x1", "exact_x2", "exact_x3", "exact_x4", "exact_x5", "sweep_drain",
      "bound_constants", "abort_launch":
        chv_directed_exact::run(env, name);
      default: chv_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    string name;
    int seed;
    int timeout;
    bit finished;

    finished = 0;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TIMEOUT=%d", timeout)) timeout = 4000000;
    process::self().srandom(seed);
    $display("test %s seed %0d build %s", name, seed, BUILD);

    env = new(ctl, axil, axi, synd, result);
    tests = new(env);
    ctl.rst_n = 0;
    result.tready = 0;
    env.idle();
    repeat (8) @(posedge clk);
    ctl.rst_n <= 1;
    @(posedge clk);
    env.start();

    fork
      begin
        run_test(name);
        finished = 1;
      end
      begin
        wait (ctl.cycle >= timeout);
      end
    join_any
    if (!finished) chv_log::error($sformatf("watchdog: test %s still running after %0d cycles", name, timeout));
    repeat (20) @(posedge clk);
    if (env.expected.size() != 0 && finished)
      chv_log::error($sformatf("%0d submitted jobs have no result", env.expected.size()));
    if (dut.u_top_sva.failures != 0)
      chv_log::error($sformatf("%0d port assertions failed", dut.u_top_sva.failures));
    env.cov.report();
    chv_restore_check::report();
    $display("results %0d, worst cycle-bound use %0.3f", env.results, env.worst_bound);

    $display("best U checked on %0d corrections", env.bestu_checked);
    if (chv_log::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", chv_log::errors);
      $display("TEST FAILED");
      $fatal(1, "test %s failed", name);
    end
  end
endmodule

`default_nettype wire
