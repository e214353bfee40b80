`timescale 1ns / 1ps
`default_nettype none

module tb_win_sys;
  import chv_win_tb_pkg::*;
  import chv_winsys_pkg::*;

  logic clk = 0;
  always #8 clk = ~clk;

  // manager side
  win_ctl_if wctl (clk);
  win_axil_if axil (clk);
  win_dec_if dec (clk);
  win_stream_if round (clk);
  win_stream_if synd (clk);
  win_stream_if res (clk);
  win_stream_if commit (clk);

  // decoder side
  chv_ctl_if dctl (clk);
  chv_axil_if daxil (clk);
  chv_axi_if daxi (clk);
  chv_synd_if dsynd_unused (clk);
  chv_result_if dres (clk);
  winsys_sel_if sel (clk);

  wire [3:0] dec_wstrb;
  assign dec.wstrb = dec_wstrb;

  // one reset for the pair
  assign dctl.rst_n = wctl.rst_n;

  // decoder register writes from the host or the manager, reads from the host alone
  wire [11:0] dec_awaddr = sel.host_owns ? daxil.awaddr : dec.awaddr[11:0];
  wire dec_awvalid = sel.host_owns ? daxil.awvalid : dec.awvalid;
  wire [31:0] dec_wdata = sel.host_owns ? daxil.wdata : dec.wdata;
  wire [3:0] dec_wstrb_in = sel.host_owns ? daxil.wstrb : dec_wstrb;
  wire dec_wvalid = sel.host_owns ? daxil.wvalid : dec.wvalid;
  wire dec_bready = sel.host_owns ? daxil.bready : dec.bready;
  wire dec_awready;
  wire dec_wready;
  wire dec_bvalid;
  wire [1:0] dec_bresp;

  assign daxil.awready = sel.host_owns && dec_awready;
  assign daxil.wready = sel.host_owns && dec_wready;
  assign daxil.bvalid = sel.host_owns && dec_bvalid;
  assign daxil.bresp = dec_bresp;
  assign dec.awready = !sel.host_owns && dec_awready;
  assign dec.wready = !sel.host_owns && dec_wready;
  assign dec.bvalid = !sel.host_owns && dec_bvalid;
  assign dec.bresp = dec_bresp;

  // result stream as the decoder testbench's monitor sees it
  assign dres.tdata = res.tdata;
  assign dres.tuser = res.tuser[7:0];
  assign dres.tlast = res.tlast;
  assign dres.tvalid = res.tvalid;
  assign dres.tready = res.tready;

  chv_top u_dec (
      .clk(clk),
      .rst_n(wctl.rst_n),
      .s_axil_awaddr(dec_awaddr),
      .s_axil_awvalid(dec_awvalid),
      .s_axil_awready(dec_awready),
      .s_axil_wdata(dec_wdata),
      .s_axil_wstrb(dec_wstrb_in),
      .s_axil_wvalid(dec_wvalid),
      .s_axil_wready(dec_wready),
      .s_axil_bresp(dec_bresp),
      .s_axil_bvalid(dec_bvalid),
      .s_axil_bready(dec_bready),
      .s_axil_araddr(daxil.araddr),
      .s_axil_arvalid(daxil.arvalid),
      .s_axil_arready(daxil.arready),
      .s_axil_rdata(daxil.rdata),
      .s_axil_rresp(daxil.rresp),
      .s_axil_rvalid(daxil.rvalid),
      .s_axil_rready(daxil.rready),
      .s_axi_awid(daxi.awid),
      .s_axi_awaddr(daxi.awaddr),
      .s_axi_awlen(daxi.awlen),
      .s_axi_awsize(daxi.awsize),
      .s_axi_awburst(daxi.awburst),
      .s_axi_awvalid(daxi.awvalid),
      .s_axi_awready(daxi.awready),
      .s_axi_wdata(daxi.wdata),
      .s_axi_wstrb(daxi.wstrb),
      .s_axi_wlast(daxi.wlast),
      .s_axi_wvalid(daxi.wvalid),
      .s_axi_wready(daxi.wready),
      .s_axi_bid(daxi.bid),
      .s_axi_bresp(daxi.bresp),
      .s_axi_bvalid(daxi.bvalid),
      .s_axi_bready(daxi.bready),
      .s_axi_arid(daxi.arid),
      .s_axi_araddr(daxi.araddr),
      .s_axi_arlen(daxi.arlen),
      .s_axi_arsize(daxi.arsize),
      .s_axi_arburst(daxi.arburst),
      .s_axi_arvalid(daxi.arvalid),
      .s_axi_arready(daxi.arready),
      .s_axi_rid(daxi.rid),
      .s_axi_rdata(daxi.rdata),
      .s_axi_rresp(daxi.rresp),
      .s_axi_rlast(daxi.rlast),
      .s_axi_rvalid(daxi.rvalid),
      .s_axi_rready(daxi.rready),
      .s_axis_tdata(synd.tdata),
      .s_axis_tuser(synd.tuser),
      .s_axis_tlast(synd.tlast),
      .s_axis_tvalid(synd.tvalid),
      .s_axis_tready(synd.tready),
      .m_axis_tdata(res.tdata),
      .m_axis_tuser(res.tuser[7:0]),
      .m_axis_tlast(res.tlast),
      .m_axis_tvalid(res.tvalid),
      .m_axis_tready(res.tready),
      .irq(dctl.irq)
  );

  chv_win_top u_win (
      .clk(clk),
      .rst_n(wctl.rst_n),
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
      .irq(wctl.irq)
  );

  // cycle counts of both testbenches, the manager's from the first cycle out of reset
  initial begin
    wctl.cycle = 0;
    wctl.resets = 0;
    dctl.cycle = 0;
    dctl.stalls = 0;
  end

  always @(posedge clk) begin
    wctl.cycle <= wctl.rst_n ? wctl.cycle + 1 : 0;
    dctl.cycle <= dctl.cycle + 1;
    if (wctl.rst_n && res.tvalid && !res.tready) dctl.stalls <= dctl.stalls + 1;
  end

  always @(negedge wctl.rst_n) wctl.resets <= wctl.resets + 1;

  winsys_bench bench;

  initial begin
    string name;
    string case_name;
    string label;
    int seed;
    int first;
    int count;
    int mode;
    int search;
    int period;
    int timeout_cycles;
    int errors;

    if (!$value$plusargs("TEST=%s", name)) name = "stream";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASE=%s", case_name)) case_name = "win_bb72_w2";
    if (!$value$plusargs("LABEL=%s", label)) label = "p010";
    if (!$value$plusargs("FIRST=%d", first)) first = 0;
    if (!$value$plusargs("STREAMS=%d", count)) count = 4;
    if (!$value$plusargs("MODE=%d", mode)) mode = 0;
    if (!$value$plusargs("SEARCH=%d", search)) search = 0;
    if (!$value$plusargs("PERIOD=%d", period)) period = 400;
    if (!$value$plusargs("TIMEOUT=%d", timeout_cycles)) timeout_cycles = 20000000;
    process::self().srandom(seed);
    win_log::info($sformatf("test %s seed %0d, manager build %s, decoder build %s", name, seed, chv_win_tb_pkg::BUILD,
                            chv_tb_pkg::BUILD));

    wctl.rst_n = 0;
    sel.host_owns = 1;
    commit.tready = 0;
    bench = new(wctl, axil, dec, round, synd, res, commit, dctl, daxil, daxi, dsynd_unused, dres, sel);
    bench.idle();
    bench.start();
    fork
      begin
        repeat (timeout_cycles) @(posedge clk);
        win_log::error($sformatf("time-out after %0d cycles", timeout_cycles));
        $display("TEST FAILED %s", name);
        $fatal(1, "time-out");
      end
    join_none
    repeat (8) @(posedge clk);
    wctl.rst_n <= 1;
    repeat (2) @(posedge clk);

    // every test is a set of streams of one case, named by its plusargs
    if (name.substr(0, 5) == "stream") bench.run(case_name, label, first, count, mode[0], search[0], period);
    else win_log::error($sformatf("unknown test %s", name));

    repeat (50) @(posedge clk);
    bench.report();
    if (bench.streams_run != count) win_log::error($sformatf("%0d of %0d streams ran", bench.streams_run, count));
    if (bench.env.expected.size() != 0)
      win_log::error($sformatf("%0d decoder jobs have no result", bench.env.expected.size()));
    if (bench.sb.model.writes.size() != 0 || bench.sb.model.synd.size() != 0 || bench.sb.model.commits.size() != 0)
      win_log::error($sformatf("left at the end: %0d writes, %0d syndrome and %0d commit packets",
                               bench.sb.model.writes.size(), bench.sb.model.synd.size(),
                               bench.sb.model.commits.size()));
    if (u_dec.u_top_sva.failures != 0)
      win_log::error($sformatf("%0d decoder port assertions failed", u_dec.u_top_sva.failures));
    errors = win_log::errors + chv_tb_pkg::chv_log::errors;
    if (errors == 0) begin
      $display("TEST PASSED %s", name);
      $finish;
    end else begin
      $display("TEST FAILED %s with %0d errors", name, errors);
      $fatal(1, "%0d errors", errors);
    end
  end
endmodule

`default_nettype wire
