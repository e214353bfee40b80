class chv_knobs;
  rand int unsigned axil_delay;
  rand int unsigned axi_gap_pct;
  rand int unsigned axis_gap_pct;
  rand int unsigned sink_stall_pct;
  rand int unsigned bready_delay;

  constraint c {
    axil_delay inside {[0:3]};
    axi_gap_pct inside {[0:40]};
    axis_gap_pct inside {[0:50]};
    sink_stall_pct inside {[0:60]};
    bready_delay inside {[0:3]};
  }

  function void quiet();
    axil_delay = 0;
    axi_gap_pct = 0;
    axis_gap_pct = 0;
    sink_stall_pct = 0;
    bready_delay = 0;
  endfunction
endclass

class chv_axil_master;
  virtual chv_axil_if vif;
  virtual chv_ctl_if ctl;
  chv_knobs knobs;
  std::semaphore lock;

  function new(virtual chv_axil_if vif, virtual chv_ctl_if ctl, chv_knobs knobs);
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

  // performed is the cycle in which the later of address and data was accepted
  task automatic write(bit [11:0] addr, bit [31:0] data, output bit [1:0] resp, output int unsigned performed);
    int unsigned aw_cycle;
    int unsigned w_cycle;
    lock.get();
    fork
      begin
        wait_cycles(chv_code_gen::pick(0, knobs.axil_delay));
        vif.awaddr <= addr;
        vif.awvalid <= 1;
        do @(posedge vif.clk); while (!vif.awready);
        aw_cycle = ctl.cycle;
        vif.awvalid <= 0;
      end
      begin
        wait_cycles(chv_code_gen::pick(0, knobs.axil_delay));
        vif.wdata <= data;
        vif.wstrb <= 4'hf;
        vif.wvalid <= 1;
        do @(posedge vif.clk); while (!vif.wready);
        w_cycle = ctl.cycle;
        vif.wvalid <= 0;
      end
    join
    performed = aw_cycle > w_cycle ? aw_cycle : w_cycle;
    wait_cycles(chv_code_gen::pick(0, knobs.bready_delay));
    vif.bready <= 1;
    do @(posedge vif.clk); while (!vif.bvalid);
    resp = vif.bresp;
    vif.bready <= 0;
    lock.put();
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp);
    lock.get();
    wait_cycles(chv_code_gen::pick(0, knobs.axil_delay));
    vif.araddr <= addr;
    vif.arvalid <= 1;
    do @(posedge vif.clk); while (!vif.arready);
    vif.arvalid <= 0;
    wait_cycles(chv_code_gen::pick(0, knobs.bready_delay));
    vif.rready <= 1;
    do @(posedge vif.clk); while (!vif.rvalid);
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 0;
    lock.put();
  endtask

endclass

class chv_axi_master;
  virtual chv_axi_if vif;
  chv_knobs knobs;
  std::semaphore lock;

  function new(virtual chv_axi_if vif, chv_knobs knobs);
    this.vif = vif;
    this.knobs = knobs;
    lock = new(1);
  endfunction

  function void idle();
    vif.awvalid = 0;
    vif.wvalid = 0;
    vif.wlast = 0;
    vif.bready = 0;
    vif.arvalid = 0;
    vif.rready = 0;
    vif.awid = 0;
    vif.awaddr = 0;
    vif.awlen = 0;
    vif.awsize = 0;
    vif.awburst = 0;
    vif.wdata = 0;
    vif.wstrb = 0;
    vif.arid = 0;
    vif.araddr = 0;
    vif.arlen = 0;
    vif.arsize = 0;
    vif.arburst = 0;
  endfunction

  task automatic gap();
    while (chv_code_gen::pick(0, 99) < knobs.axi_gap_pct) @(posedge vif.clk);
  endtask

  task automatic write(bit [19:0] addr, bit [63:0] data[$], bit [7:0] strb[$], output bit [1:0] resp,
                       input bit [1:0] burst = 2'b01, input bit [2:0] size = 3'd3);
    bit [3:0] id = chv_code_gen::pick(0, 15);
    lock.get();
    fork
      begin
        gap();
        vif.awid <= id;
        vif.awaddr <= addr;
        vif.awlen <= data.size() - 1;
        vif.awsize <= size;
        vif.awburst <= burst;
        vif.awvalid <= 1;
        do @(posedge vif.clk); while (!vif.awready);
        vif.awvalid <= 0;
      end
      begin
        foreach (data[i]) begin
          gap();
          vif.wdata <= data[i];
          vif.wstrb <= strb[i];
          vif.wlast <= i == data.size() - 1;
          vif.wvalid <= 1;
          do @(posedge vif.clk); while (!vif.wready);
          vif.wvalid <= 0;
          vif.wlast <= 0;
        end
      end
    join
    gap();
    vif.bready <= 1;
    do @(posedge vif.clk); while (!vif.bvalid);
    resp = vif.bresp;
    if (vif.bid != id) chv_log::error($sformatf("s_axi BID %0d for AWID %0d", vif.bid, id));
    vif.bready <= 0;
    lock.put();
  endtask

  // reads are unsupported, so every beat must be zero with SLVERR
  task automatic read(bit [19:0] addr, int beats, output int bad);
    bit [3:0] id = chv_code_gen::pick(0, 15);
    int count = 0;
    bad = 0;
    lock.get();
    gap();
    vif.arid <= id;
    vif.araddr <= addr;
    vif.arlen <= beats - 1;
    vif.arsize <= 3;
    vif.arburst <= 2'b01;
    vif.arvalid <= 1;
    do @(posedge vif.clk); while (!vif.arready);
    vif.arvalid <= 0;
    while (1) begin
      vif.rready <= chv_code_gen::pick(0, 99) >= knobs.axi_gap_pct;
      @(posedge vif.clk);
      if (vif.rvalid && vif.rready) begin
        count++;
        if (vif.rdata != 0 || vif.rresp != 2'b10 || vif.rid != id) bad++;
        if (vif.rlast != (count == beats)) bad++;
        if (vif.rlast) break;
      end
    end
    vif.rready <= 0;
    lock.put();
  endtask
endclass

class chv_packet;
  bit [7:0] tag;
  bit [63:0] words[$];
  int bitcount;
  int last_beat;
  bit started;
  bit finished;
  int unsigned first_cycle;
  int unsigned last_cycle;
  int unsigned last_stalls;

  function new(bit [7:0] tag, bit s[], int m);
    this.tag = tag;
    for (int b = 0; b < (m + 63) / 64; b++) begin
      bit [63:0] word = 0;
      for (int i = 0; i < 64 && 64 * b + i < m; i++) word[i] = s[64*b+i];
      words.push_back(word);
    end
    bitcount = m;
    last_beat = words.size() - 1;
  endfunction
endclass

class chv_synd_source;
  virtual chv_synd_if vif;
  virtual chv_ctl_if ctl;
  chv_knobs knobs;
  chv_packet queue[$];
  int sent;
  bit flush;

  function new(virtual chv_synd_if vif, virtual chv_ctl_if ctl, chv_knobs knobs);
    this.vif = vif;
    this.ctl = ctl;
    this.knobs = knobs;
  endfunction

  function void idle();
    vif.tvalid = 0;
    vif.tlast = 0;
    vif.tdata = 0;
    vif.tuser = 0;
  endfunction

  task automatic send(chv_packet packet);
    for (int b = 0; b <= packet.last_beat; b++) begin
      while (chv_code_gen::pick(0, 99) < knobs.axis_gap_pct) @(posedge vif.clk);
      vif.tdata <= b < packet.words.size() ? packet.words[b] : 64'(chv_code_gen::pick(0, 32'h7fffffff));
      vif.tuser <= {b == packet.last_beat ? packet.bitcount[15:0] : 16'(chv_code_gen::pick(0, 65535)), packet.tag};
      vif.tlast <= b == packet.last_beat;
      vif.tvalid <= 1;
      do @(posedge vif.clk); while (!vif.tready && !flush);
      if (flush) begin
        vif.tvalid <= 0;
        vif.tlast <= 0;
        return;
      end
      if (b == 0) begin
        packet.started = 1;
        packet.first_cycle = ctl.cycle;
      end
      vif.tvalid <= 0;
      vif.tlast <= 0;
    end
    packet.last_cycle = ctl.cycle;
    packet.last_stalls = ctl.stalls;
    packet.finished = 1;
    sent++;
  endtask

  task automatic run();
    forever begin
      chv_packet packet;
      wait (queue.size() > 0);
      packet = queue.pop_front();
      flush = 0;
      send(packet);
    end
  endtask
endclass

class chv_result_sink;
  virtual chv_result_if vif;
  chv_knobs knobs;

  function new(virtual chv_result_if vif, chv_knobs knobs);
    this.vif = vif;
    this.knobs = knobs;
  endfunction

  task automatic run();
    forever begin
      vif.tready <= chv_code_gen::pick(0, 99) >= knobs.sink_stall_pct;
      @(posedge vif.clk);
    end
  endtask
endclass
