`default_nettype none
`timescale 1ns / 1ps

module tb_osd_top;
  import chv_osd_tb_pkg::*;

  logic clk = 0;
  always #8 clk = ~clk;

  osd_ctl_if ctl (clk);
  osd_axil_if axil (clk);
  osd_axi_if axi (clk);
  osd_stream_if s_axis (clk);
  osd_stream_if m_axis (clk);

  chv_osd_top dut (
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
      .s_axis_tdata(s_axis.tdata),
      .s_axis_tuser(s_axis.tuser),
      .s_axis_tlast(s_axis.tlast),
      .s_axis_tvalid(s_axis.tvalid),
      .s_axis_tready(s_axis.tready),
      .m_axis_tdata(m_axis.tdata),
      .m_axis_tuser(m_axis.tuser),
      .m_axis_tlast(m_axis.tlast),
      .m_axis_tvalid(m_axis.tvalid),
      .m_axis_tready(m_axis.tready),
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
  wire [15:0] handshakes = {axil.awready, axil.wready, axil.arready, axil.bvalid, axil.rvalid, axi.awready,
                            axi.wready, axi.arready, axi.bvalid, axi.rvalid, s_axis.tready, m_axis.tvalid,
                            ctl.irq, 3'b000};
  int unknown_reports;
  int idle_unknown;

  always @(posedge clk) begin
    if ((!ctl.rst_n && !was_running || ctl.rst_n && ctl.cycle == 0) && handshakes !== 16'd0)
      osd_log::error($sformatf("ready, valid or irq %b in reset or cycle 0", handshakes));
    if (ctl.rst_n && unknown_reports < 5 &&
        ($isunknown(handshakes) || (axil.bvalid === 1'b1 && $isunknown(axil.bresp)) ||
         (axil.rvalid === 1'b1 && $isunknown({axil.rdata, axil.rresp})) ||
         (axi.bvalid === 1'b1 && $isunknown({axi.bid, axi.bresp})) ||
         (axi.rvalid === 1'b1 && $isunknown({axi.rid, axi.rdata, axi.rresp, axi.rlast})) ||
         (m_axis.tvalid === 1'b1 && $isunknown({m_axis.tdata, m_axis.tuser, m_axis.tlast})))) begin
      unknown_reports++;
      osd_log::error($sformatf("unknown output in cycle %0d: ready and valid %b, s_axil %b %h %b, s_axi %h %b %h %h %b %b, m_axis %h %h %b",
                               ctl.cycle, handshakes, axil.bresp, axil.rdata, axil.rresp, axi.bid, axi.bresp, axi.rid,
                               axi.rdata, axi.rresp, axi.rlast, m_axis.tdata, m_axis.tuser, m_axis.tlast));
    end

    // payload without its valid is not bound by the interface rules, so it is only counted
    if (ctl.rst_n && $isunknown({axil.bresp, axil.rdata, axil.rresp, axi.bid, axi.bresp, axi.rid, axi.rdata,
                                 axi.rresp, axi.rlast, m_axis.tdata, m_axis.tuser, m_axis.tlast})) begin
      if (idle_unknown == 0)
        osd_log::info($sformatf("unknown payload with valid low in cycle %0d: s_axi bid %h rid %h rlast %b", ctl.cycle,
                                axi.bid, axi.rid, axi.rlast));
      idle_unknown++;
    end
  end

  osd_env env;
  osd_tests tests;

  task automatic apply_reset(int cycles);
    @(posedge clk);
    ctl.rst_n <= 0;
    repeat (cycles) @(posedge clk);
    env.idle();
    ctl.rst_n <= 1;
  endtask

  initial begin
    string name;
    int seed;
    string case_name;
    int timeout_cycles;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "osd_rand_mixed";
    process::self().srandom(seed);
    ctl.rst_n = 0;
    env = new(ctl, axil, axi, s_axis, m_axis);
    tests = new(env, ctl);
    env.idle();
    m_axis.tready = 0;
    env.start();
    if (!$value$plusargs("TIMEOUT=%d", timeout_cycles)) timeout_cycles = 4000000;
    fork
      begin
        repeat (timeout_cycles) @(posedge clk);
        osd_log::error($sformatf("time-out after %0d cycles, %0d results missing, %0d of %0d packets sent, packet in flight %0d, jobs in the block %0d, s_axis valid %b ready %b",
                                 timeout_cycles, env.sb.expected.size(), env.source.sent, env.queued, env.sb.incoming != null,
                                 env.sb.in_block, s_axis.tvalid, s_axis.tready));
        osd_log::info($sformatf("monitor last cycle %0d, now %0d", env.sb.last_cycle, ctl.cycle));
        osd_log::info($sformatf("s_axil aw %b%b w %b%b b %b%b ar %b%b r %b%b, s_axi aw %b%b w %b%b b %b%b ar %b%b r %b%b",
                                axil.awvalid, axil.awready, axil.wvalid, axil.wready, axil.bvalid, axil.bready,
                                axil.arvalid, axil.arready, axil.rvalid, axil.rready, axi.awvalid, axi.awready,
                                axi.wvalid, axi.wready, axi.bvalid, axi.bready, axi.arvalid, axi.arready,
                                axi.rvalid, axi.rready));
        $display("TEST FAILED %s", name);
        $fatal(1, "time-out");
      end
    join_none
    apply_reset(4);
    osd_log::info($sformatf("test %s, seed %0d, build %s", name, seed, BUILD));
    case (name)
      "smoke": tests.smoke();
      "random": tests.random_tables(4, 40);
      "cases": tests.cases(case_name);
      "commit_dims": tests.commit_dims();
      "commit_faults": tests.commit_faults();
      "bound_worst": tests.bound_worst();
      "after_fail": tests.after_fail();
      "abort": tests.abort();
      "abort_elim_end": tests.abort_elim_end();
      "abort_cs_end": tests.abort_cs_end();
      "reset_start": tests.reset_start();
      "reset_traffic": tests.reset_traffic();
      "traffic": tests.traffic();
      "stale_cover": tests.stale_cover();
      "poll": tests.poll();
      "axil_order": tests.axil_order();
      "candidates": tests.candidates();
      "interrupts": tests.interrupts();
      "rejections": tests.rejections();
      "table_corners": tests.table_corners();
      default: osd_log::error($sformatf("unknown test %s", name));
    endcase
    finish_test(name);
  end

  task automatic finish_test(string name);
    env.drain(20000);
    if (env.sb.expected.size() != 0 || env.sb.incoming != null)
      osd_log::error($sformatf("%0d results missing at the end", env.sb.expected.size()));
    osd_log::info($sformatf("%0d results checked: %0d success, %0d uncovered, %0d unsolvable, %0d internal, %0d aborted, %0d rejected",
                            env.sb.checked, env.sb.status_count[0], env.sb.status_count[1], env.sb.status_count[2],
                            env.sb.status_count[3], env.sb.status_count[4], env.sb.status_count[5]));
    if (env.sb.checked == 0) osd_log::error("no result checked");
    else osd_log::info($sformatf("least slack to the cycle bound %0d: %s", env.sb.least_slack, env.sb.least_slack_job));
    osd_log::info($sformatf("chosen OSD-0 %0d, single %0d, pair %0d, R_MAX overflow %0d, rank deficient %0d, stalled %0d, cover %0.1f %% and %0.1f %%",
                            env.sb.chosen_count[0], env.sb.chosen_count[1], env.sb.chosen_count[2], env.sb.overflow_count,
                            env.sb.deficient_count, env.sb.stalled_count, env.sb.result_cg.get_coverage(),
                            env.sb.event_cg.get_coverage()));
    if (idle_unknown > 0) osd_log::info($sformatf("%0d cycles with unknown payload and valid low", idle_unknown));
    if (osd_log::errors == 0) begin
      $display("TEST PASSED %s", name);
      $finish;
    end else begin
      $display("TEST FAILED %s with %0d errors", name, osd_log::errors);
      $fatal(1, "%0d errors", osd_log::errors);
    end
  endtask
endmodule

`default_nettype wire
