`default_nettype none

module chv_regs_q_sva #(
    parameter PERF_CYCLES_W = 10,
    parameter PERF_SLOTS_W  = 15
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_axil_awvalid,
    input wire                     s_axil_awready,
    input wire                     s_axil_wvalid,
    input wire                     s_axil_wready,
    input wire [              1:0] s_axil_bresp,
    input wire                     s_axil_bvalid,
    input wire                     s_axil_bready,
    input wire                     s_axil_arvalid,
    input wire                     s_axil_arready,
    input wire [             31:0] s_axil_rdata,
    input wire [              1:0] s_axil_rresp,
    input wire                     s_axil_rvalid,
    input wire                     s_axil_rready,
    input wire                     ar_have,
    input wire                     aw_have,
    input wire                     w_have,
    input wire                     irq,
    input wire                     commit_req,
    input wire                     commit_done,
    input wire                     jobs_active,
    input wire                     jobq_push,
    input wire [              1:0] jobq_push_slot,
    input wire                     job_start,
    input wire [              1:0] jobq_head_slot,
    input wire [              2:0] queue_count,
    input wire                     abort_queued,
    input wire [              1:0] abort_slot,
    input wire [              3:0] compl_count,
    input wire                     compl_pop,
    input wire                     result_done,
    input wire                     cnt_clear,
    input wire                     perf_sweep,
    input wire [PERF_CYCLES_W-1:0] perf_cycles,
    input wire [ PERF_SLOTS_W-1:0] perf_slots,
    input wire [             31:0] perf_sweeps_count,
    input wire [             31:0] perf_cycles_count,
    input wire [             31:0] perf_slots_count
);
  // checks that look back a cycle start two edges after reset release, since
  // rst_n may rise on a clock edge and the past sample would predate the reset
  logic reset_settled = 1'b0;
  logic reset_released = 1'b0;
  always @(posedge clk) begin
    reset_released <= rst_n;
    reset_settled  <= reset_released && rst_n;
  end

  // slots holding a job that was pushed and not yet popped
  logic [3:0] occupied;

  always @(posedge clk) begin
    if (!rst_n) begin
      occupied <= 4'b0000;
    end else begin
      if (jobq_push) begin
        occupied[jobq_push_slot] <= 1'b1;
      end
      if (job_start) begin
        occupied[jobq_head_slot] <= 1'b0;
      end
    end
  end

  // a reset edge in the previous cycle, starts at zero because the checker is not reset itself
  bit reset_edge = 1'b0;

  always @(posedge clk) begin
    reset_edge <= !rst_n;
  end

  // quiet outputs in reset and the cycle after it
  ready_low_after_reset :
  assert property (@(posedge clk) reset_edge |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready &&
      !s_axil_bvalid && !s_axil_rvalid && !irq);

  // s_axil handshakes
  bvalid_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  rvalid_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  one_address_each :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_axil_arready && ar_have) && !(s_axil_awready && aw_have) &&
      !(s_axil_wready && w_have));

  address_held_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_arvalid && s_axil_arready |=> ar_have);

  one_response_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_rvalid && s_axil_bvalid));

  read_performed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      ar_have && !s_axil_rvalid && !s_axil_bvalid |=> s_axil_rvalid && !ar_have);

  read_before_write :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      ar_have && aw_have && w_have && !s_axil_rvalid && !s_axil_bvalid |=>
      !s_axil_bvalid && aw_have && w_have);

  write_performed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      aw_have && w_have && !ar_have && !s_axil_rvalid && !s_axil_bvalid |=>
      s_axil_bvalid && !aw_have && !w_have);

  no_response_without_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !s_axil_rvalid && !ar_have |=> !s_axil_rvalid);

  // job queue
  queue_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'd4);

  queue_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count == 3'(occupied[0] + occupied[1] + occupied[2] + occupied[3]));

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_push |-> queue_count < 3'd4);

  push_into_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_push |-> !occupied[jobq_push_slot]);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> queue_count != 3'd0);

  pop_a_pushed_job :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> occupied[jobq_head_slot]);

  abort_a_queued_job :
  assert property (@(posedge clk) disable iff (!rst_n) abort_queued |-> occupied[abort_slot]);

  // every started job gives exactly one result
  logic in_flight;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
    end else if (job_start) begin
      in_flight <= 1'b1;
    end else if (result_done) begin
      in_flight <= 1'b0;
    end
  end

  start_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !in_flight);

  result_of_a_started_job :
  assert property (@(posedge clk) disable iff (!rst_n) result_done |-> in_flight && !job_start);

  // commit requests
  commit_only_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) commit_req |-> !jobs_active);

  queue_keeps_jobs_active :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count != 0 |-> jobs_active);

  // completion queue
  compl_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) compl_count <= 4'd8);

  compl_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) compl_pop |-> compl_count != 0);

  // performance counters move only with a sweep report
  perf_counters_add_report :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      perf_sweep && !cnt_clear |=> perf_sweeps_count == $past(
      perf_sweeps_count
  ) + 1 && perf_cycles_count == $past(
      perf_cycles_count
  ) + $past(
      perf_cycles
  ) && perf_slots_count == $past(
      perf_slots_count
  ) + $past(
      perf_slots
  ));

  perf_counters_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) !perf_sweep && !cnt_clear |=> $stable(
      perf_sweeps_count
  ) && $stable(
      perf_cycles_count
  ) && $stable(
      perf_slots_count
  ));

  full_queue_cover :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count == 3'd4);

  compl_overflow_cover :
  cover property (@(posedge clk) disable iff (!rst_n) result_done && compl_count == 4'd8);

endmodule

bind chv_regs_q chv_regs_q_sva #(
    .PERF_CYCLES_W(PERF_CYCLES_W),
    .PERF_SLOTS_W (PERF_SLOTS_W)
) u_regs_q_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .ar_have          (u_axil.ar_have_reg),
    .aw_have          (u_axil.aw_have_reg),
    .w_have           (u_axil.w_have_reg),
    .irq              (irq),
    .commit_req       (commit_req),
    .commit_done      (commit_done),
    .jobs_active      (jobs_active),
    .jobq_push        (jobq_push),
    .jobq_push_slot   (jobq_push_slot),
    .job_start        (job_start),
    .jobq_head_slot   (jobq_head_slot),
    .queue_count      (queue_count_reg),
    .abort_queued     (abort_queued),
    .abort_slot       (abort_slot),
    .compl_count      (compl_count_reg),
    .compl_pop        (compl_pop),
    .result_done      (result_done),
    .cnt_clear        (wr_cnt_clear),
    .perf_sweep       (perf_sweep),
    .perf_cycles      (perf_cycles),
    .perf_slots       (perf_slots),
    .perf_sweeps_count(perf_sweeps_reg),
    .perf_cycles_count(perf_cycles_reg),
    .perf_slots_count (perf_slots_reg)
);

bind chv_axil_slave chv_axil_slave_sva #(
    .GRANT_STAGE(GRANT_STAGE)
) u_axil_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .ar_have       (ar_have_reg),
    .aw_have       (aw_have_reg),
    .w_have        (w_have_reg),
    .rd_en         (rd_en),
    .rd_data       (rd_data),
    .rd_error      (rd_error),
    .wr_en         (wr_en),
    .wr_error      (wr_error)
);

`default_nettype wire
