class osd_knobs;
  int gap_pct = 20;
  int axil_delay = 3;
  int ready_pct = 100;
  int max_stall = 8;
  int bready_delay = 0;
  bit manual_ready;

  static function int pick(int low, int high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction
endclass

class osd_axil_master;
  virtual osd_axil_if vif;
  virtual osd_ctl_if ctl;
  osd_knobs knobs;
  semaphore lock;

  function new(virtual osd_axil_if vif, virtual osd_ctl_if ctl, osd_knobs knobs);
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

  task automatic write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp);
    int epoch;
    lock.get();
    epoch = ctl.resets;
    fork
      begin
        wait_cycles(osd_knobs::pick(0, knobs.axil_delay));
        vif.awaddr <= addr;
        vif.awvalid <= 1;
        do @(posedge vif.clk); while (!(vif.awvalid && vif.awready && ctl.rst_n) && ctl.resets == epoch);
        vif.awvalid <= 0;
      end
      begin
        wait_cycles(osd_knobs::pick(0, knobs.axil_delay));
        vif.wdata <= data;
        vif.wstrb <= 4'hf;
        vif.wvalid <= 1;
        do @(posedge vif.clk); while (!(vif.wvalid && vif.wready && ctl.rst_n) && ctl.resets == epoch);
        vif.wvalid <= 0;
      end
    join
    if (ctl.resets == epoch) wait_cycles(osd_knobs::pick(0, knobs.axil_delay));
    vif.bready <= 1;
    do @(posedge vif.clk); while (!(vif.bready && vif.bvalid && ctl.rst_n) && ctl.resets == epoch);
    resp = vif.bresp;
    vif.bready <= 0;
    lock.put();
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    int epoch;
    lock.get();
    epoch = ctl.resets;
    wait_cycles(osd_knobs::pick(0, knobs.axil_delay));
    vif.araddr <= addr;
    vif.arvalid <= 1;
    do @(posedge vif.clk); while (!(vif.arvalid && vif.arready && ctl.rst_n) && ctl.resets == epoch);
    vif.arvalid <= 0;
    if (ctl.resets == epoch) wait_cycles(osd_knobs::pick(0, knobs.axil_delay));
    vif.rready <= 1;
    do @(posedge vif.clk); while (!(vif.rready && vif.rvalid && ctl.rst_n) && ctl.resets == epoch);
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 0;
    lock.put();
  endtask
endclass

class osd_axi_master;
  virtual osd_axi_if vif;
  virtual osd_ctl_if ctl;
  osd_knobs knobs;
  semaphore lock;

  function new(virtual osd_axi_if vif, virtual osd_ctl_if ctl, osd_knobs knobs);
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
    vif.awid = 0;
    vif.awaddr = 0;
    vif.awlen = 0;
    vif.awsize = 3;
    vif.awburst = 1;
    vif.wdata = 0;
    vif.wstrb = 0;
    vif.wlast = 0;
    vif.arid = 0;
    vif.araddr = 0;
    vif.arlen = 0;
    vif.arsize = 3;
    vif.arburst = 1;
  endfunction

  task automatic gap();
    while (osd_knobs::pick(0, 99) < knobs.gap_pct) @(posedge vif.clk);
  endtask

  // one burst, any length, with its own size and burst type
  task automatic write(bit [19:0] addr, bit [63:0] data[$], bit [7:0] strb[$], output bit [1:0] resp,
                       input bit [2:0] size = 3, input bit [1:0] burst = 1, input bit [3:0] id = 0);
    int epoch;
    lock.get();
    epoch = ctl.resets;
    gap();
    vif.awid <= id;
    vif.awaddr <= addr;
    vif.awlen <= data.size() - 1;
    vif.awsize <= size;
    vif.awburst <= burst;
    vif.awvalid <= 1;
    do @(posedge vif.clk); while (!(vif.awvalid && vif.awready && ctl.rst_n) && ctl.resets == epoch);
    vif.awvalid <= 0;
    if (ctl.resets != epoch) data.delete();
    foreach (data[i]) begin
      gap();
      if (ctl.resets != epoch) break;
      vif.wdata <= data[i];
      vif.wstrb <= strb[i];
      vif.wlast <= i == data.size() - 1;
      vif.wvalid <= 1;
      do @(posedge vif.clk); while (!(vif.wvalid && vif.wready && ctl.rst_n) && ctl.resets == epoch);
      vif.wvalid <= 0;
      vif.wlast <= 0;
      if (ctl.resets != epoch) break;
    end
    if (knobs.bready_delay > 0) repeat (osd_knobs::pick(1, knobs.bready_delay)) @(posedge vif.clk);
    vif.bready <= 1;
    do @(posedge vif.clk); while (!(vif.bready && vif.bvalid && ctl.rst_n) && ctl.resets == epoch);
    resp = vif.bresp;
    if (ctl.resets == epoch && vif.bid != id) osd_log::error($sformatf("s_axi bid %0d for awid %0d", vif.bid, id));
    vif.bready <= 0;
    lock.put();
  endtask

  // every beat must be zero with SLVERR, and RLAST only on the last
  task automatic read(bit [19:0] addr, int beats, bit [3:0] id = 0);
    int epoch;
    lock.get();
    epoch = ctl.resets;
    gap();
    vif.arid <= id;
    vif.araddr <= addr;
    vif.arlen <= beats - 1;
    vif.arsize <= 3;
    vif.arburst <= 1;
    vif.arvalid <= 1;
    do @(posedge vif.clk); while (!(vif.arvalid && vif.arready && ctl.rst_n) && ctl.resets == epoch);
    vif.arvalid <= 0;
    if (ctl.resets != epoch) beats = 0;
    for (int i = 0; i < beats; i++) begin
      do begin
        vif.rready <= osd_knobs::pick(0, 3) != 0;
        @(posedge vif.clk);
      end while (!(vif.rvalid && vif.rready && ctl.rst_n) && ctl.resets == epoch);
      if (ctl.resets != epoch) break;
      if (vif.rdata !== 64'd0 || vif.rresp !== 2'b10 || vif.rlast !== (i == beats - 1) || vif.rid !== id)
        osd_log::error($sformatf("s_axi read beat %0d of %0d: data %h resp %b last %b id %0d",
                                 i, beats, vif.rdata, vif.rresp, vif.rlast, vif.rid));
    end
    vif.rready <= 0;
    lock.put();
  endtask
endclass

class osd_stream_source;
  virtual osd_stream_if vif;
  virtual osd_ctl_if ctl;
  osd_knobs knobs;
  mailbox #(osd_job) jobs;
  int sent;

  function new(virtual osd_stream_if vif, virtual osd_ctl_if ctl, osd_knobs knobs);
    this.vif = vif;
    this.ctl = ctl;
    this.knobs = knobs;
    jobs = new();
  endfunction

  function void idle();
    vif.tvalid = 0;
    vif.tdata = 0;
    vif.tuser = 0;
    vif.tlast = 0;
  endfunction

  // a reset drops the packet in flight
  task automatic send(osd_job job);
    int epoch = ctl.resets;
    for (int i = 0; i < job.beats.size(); i++) begin
      while (osd_knobs::pick(0, 99) < knobs.gap_pct) @(posedge vif.clk);
      if (ctl.resets != epoch) break;
      vif.tdata <= job.beats[i];
      vif.tuser <= i == 0 ? job.tag : job.users[i];
      vif.tlast <= i == job.beats.size() - 1;
      vif.tvalid <= 1;
      do @(posedge vif.clk); while (!(vif.tvalid && vif.tready && ctl.rst_n) && ctl.resets == epoch);
      if (ctl.resets != epoch) break;
      vif.tvalid <= 0;
    end
    vif.tvalid <= 0;
    vif.tlast <= 0;
  endtask

  task automatic run();
    osd_job job;
    forever begin
      jobs.get(job);
      send(job);
      sent++;
    end
  endtask
endclass

class osd_stream_sink;
  virtual osd_stream_if vif;
  osd_knobs knobs;

  function new(virtual osd_stream_if vif, osd_knobs knobs);
    this.vif = vif;
    this.knobs = knobs;
  endfunction

  task automatic run();
    int stall;
    forever begin
      @(posedge vif.clk);
      if (knobs.manual_ready) continue;
      if (stall > 0) begin
        stall--;
        vif.tready <= 0;
      end else if (osd_knobs::pick(0, 99) >= knobs.ready_pct) begin
        stall = osd_knobs::pick(0, knobs.max_stall);
        vif.tready <= 0;
      end else vif.tready <= 1;
    end
  endtask
endclass
