`include "chv_defs.vh"
`default_nettype none

module chv_regs_q_formal (
    input wire logic clk,
    input wire logic rst_n,

    input wire logic [`CHV_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire logic                        s_axil_awvalid,
    input wire logic [                31:0] s_axil_wdata,
    input wire logic [                 3:0] s_axil_wstrb,
    input wire logic                        s_axil_wvalid,
    input wire logic                        s_axil_bready,
    input wire logic [`CHV_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire logic                        s_axil_arvalid,
    input wire logic                        s_axil_rready,

    input wire logic                  commit_done,
    input wire logic [           1:0] code_state,
    input wire logic [`CHV_ERR_W-1:0] code_err,
    input wire logic [           9:0] code_err_row,
    input wire logic [           7:0] code_err_index,

    input wire logic                     job_start,
    input wire logic                     run_active,
    input wire logic                     run_decoding,
    input wire logic [   `CHV_TAG_W-1:0] run_tag,
    input wire logic                     run_prior_buf,
    input wire logic                     result_busy,
    input wire logic                     result_done,
    input wire logic [   `CHV_TAG_W-1:0] result_tag,
    input wire logic [`CHV_STATUS_W-1:0] result_status,
    input wire logic [   `CHV_ERR_W-1:0] result_err,
    input wire logic                     stray_pulse,

    input wire logic                                       perf_sweep,
    input wire logic [         $clog2(2*`CHV_W_MAX+2)-1:0] perf_cycles,
    input wire logic [$clog2(`CHV_LANES*`CHV_W_MAX+1)-1:0] perf_slots,

    // picks the submit to follow, free in every cycle
    input wire logic watch_pick
);

  localparam QUEUE_DEPTH = `CHV_JOBQ_DEPTH;

  logic                      s_axil_awready;
  logic                      s_axil_wready;
  logic [               1:0] s_axil_bresp;
  logic                      s_axil_bvalid;
  logic                      s_axil_arready;
  logic [              31:0] s_axil_rdata;
  logic [               1:0] s_axil_rresp;
  logic                      s_axil_rvalid;
  logic                      commit_req;
  logic [              12:0] commit_n;
  logic [              11:0] commit_m;
  logic [               9:0] commit_w;
  logic                      jobs_active;
  logic [               1:0] prior_busy;
  logic                      jobq_valid;
  logic [    `CHV_TAG_W-1:0] jobq_head_tag;
  logic [   `CHV_ITER_W-1:0] jobq_head_max_iter;
  logic [   `CHV_ITER_W-1:0] jobq_head_trial_iter;
  logic [  `CHV_DEPTH_W-1:0] jobq_head_depth;
  logic [      `CHV_K_W-1:0] jobq_head_k;
  logic [ `CHV_BUDGET_W-1:0] jobq_head_budget;
  logic [               3:0] jobq_head_window;
  logic [               1:0] jobq_head_norm;
  logic                      jobq_head_prior_buf;
  logic [   `CHV_LFSR_W-1:0] jobq_head_seed;
  logic [    `CHV_ERR_W-1:0] jobq_head_err;
  logic                      jobq_head_aborted;
  logic [               1:0] jobq_head_slot;
  logic                      jobq_push;
  logic [               1:0] jobq_push_slot;
  logic [    `CHV_TAG_W-1:0] jobq_push_tag;
  logic                      jobq_push_wait;
  logic                      abort_queued;
  logic [               1:0] abort_slot;
  logic                      abort_run;
  logic [`CHV_TIMEOUT_W-1:0] synd_timeout;
  logic                      irq;

  chv_regs_q dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awvalid      (s_axil_awvalid),
      .s_axil_awready      (s_axil_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (s_axil_wvalid),
      .s_axil_wready       (s_axil_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (s_axil_bvalid),
      .s_axil_bready       (s_axil_bready),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arvalid      (s_axil_arvalid),
      .s_axil_arready      (s_axil_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (s_axil_rvalid),
      .s_axil_rready       (s_axil_rready),
      .commit_req          (commit_req),
      .commit_n            (commit_n),
      .commit_m            (commit_m),
      .commit_w            (commit_w),
      .commit_done         (commit_done),
      .code_state          (code_state),
      .code_err            (code_err),
      .code_err_row        (code_err_row),
      .code_err_index      (code_err_index),
      .jobs_active         (jobs_active),
      .prior_busy          (prior_busy),
      .jobq_valid          (jobq_valid),
      .jobq_head_tag       (jobq_head_tag),
      .jobq_head_max_iter  (jobq_head_max_iter),
      .jobq_head_trial_iter(jobq_head_trial_iter),
      .jobq_head_depth     (jobq_head_depth),
      .jobq_head_k         (jobq_head_k),
      .jobq_head_budget    (jobq_head_budget),
      .jobq_head_window    (jobq_head_window),
      .jobq_head_norm      (jobq_head_norm),
      .jobq_head_prior_buf (jobq_head_prior_buf),
      .jobq_head_seed      (jobq_head_seed),
      .jobq_head_err       (jobq_head_err),
      .jobq_head_aborted   (jobq_head_aborted),
      .jobq_head_slot      (jobq_head_slot),
      .jobq_push           (jobq_push),
      .jobq_push_slot      (jobq_push_slot),
      .jobq_push_tag       (jobq_push_tag),
      .jobq_push_wait      (jobq_push_wait),
      .abort_queued        (abort_queued),
      .abort_slot          (abort_slot),
      .abort_run           (abort_run),
      .synd_timeout        (synd_timeout),
      .job_start           (job_start),
      .run_active          (run_active),
      .run_decoding        (run_decoding),
      .run_tag             (run_tag),
      .run_prior_buf       (run_prior_buf),
      .result_busy         (result_busy),
      .result_done         (result_done),
      .result_tag          (result_tag),
      .result_status       (result_status),
      .result_err          (result_err),
      .stray_pulse         (stray_pulse),
      .perf_sweep          (perf_sweep),
      .perf_cycles         (perf_cycles),
      .perf_slots          (perf_slots),
      .irq                 (irq)
  );

  // first cycle and previous inputs
  logic                        first_cycle = 1'b1;
  logic                        prev_rst_n;
  logic                        prev_awvalid;
  logic                        prev_awready;
  logic [`CHV_AXIL_ADDR_W-1:0] prev_awaddr;
  logic                        prev_wvalid;
  logic                        prev_wready;
  logic [                31:0] prev_wdata;
  logic [                 3:0] prev_wstrb;
  logic                        prev_arvalid;
  logic                        prev_arready;
  logic [`CHV_AXIL_ADDR_W-1:0] prev_araddr;

  always_ff @(posedge clk) begin
    first_cycle  <= 1'b0;
    prev_rst_n   <= rst_n;
    prev_awvalid <= s_axil_awvalid;
    prev_awready <= s_axil_awready;
    prev_awaddr  <= s_axil_awaddr;
    prev_wvalid  <= s_axil_wvalid;
    prev_wready  <= s_axil_wready;
    prev_wdata   <= s_axil_wdata;
    prev_wstrb   <= s_axil_wstrb;
    prev_arvalid <= s_axil_arvalid;
    prev_arready <= s_axil_arready;
    prev_araddr  <= s_axil_araddr;
  end

  // register master
  reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  no_valid_in_reset :
  assume property (@(posedge clk) rst_n || (!s_axil_awvalid && !s_axil_wvalid && !s_axil_arvalid));

  aw_held :
  assume property (@(posedge clk) first_cycle || !prev_rst_n || !rst_n || !prev_awvalid ||
      prev_awready || (s_axil_awvalid && s_axil_awaddr == prev_awaddr));

  w_held :
  assume property (@(posedge clk) first_cycle || !prev_rst_n || !rst_n || !prev_wvalid ||
      prev_wready || (s_axil_wvalid && s_axil_wdata == prev_wdata && s_axil_wstrb == prev_wstrb));

  ar_held :
  assume property (@(posedge clk) first_cycle || !prev_rst_n || !rst_n || !prev_arvalid ||
      prev_arready || (s_axil_arvalid && s_axil_araddr == prev_araddr));

  // run controller
  logic run_model;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_model <= 1'b0;
    end else if (job_start) begin
      run_model <= 1'b1;
    end else if (result_done) begin
      run_model <= 1'b0;
    end
  end

  run_follows_starts :
  assume property (@(posedge clk) first_cycle || !rst_n || run_active == run_model);

  start_needs_head :
  assume property (@(posedge clk) !job_start || (jobq_valid && !run_active));

  done_while_running :
  assume property (@(posedge clk) !result_done || run_active);

  decoding_while_running :
  assume property (@(posedge clk) !run_decoding || run_active);

  // watched submit
  localparam ENTRY_W = 2 * `CHV_ITER_W + `CHV_DEPTH_W + `CHV_K_W + `CHV_BUDGET_W + 4 + 2 + 1 +
      `CHV_LFSR_W + `CHV_ERR_W;

  localparam [1:0] WATCH_IDLE = 2'd0;
  localparam [1:0] WATCH_QUEUED = 2'd1;
  localparam [1:0] WATCH_POPPED = 2'd2;

  logic [            1:0] watch_state;
  logic [            1:0] watch_slot;
  logic [            2:0] watch_ahead;
  logic                   watch_refilled;
  logic                   watch_abort_named;
  logic [ `CHV_TAG_W-1:0] watch_tag;
  logic [    ENTRY_W-1:0] watch_entry;

  logic                   pop;
  logic                   watch_push;
  logic                   watch_pop;
  logic                   abort_names_watch;

  // settings as stored, in one vector per slot
  logic [    ENTRY_W-1:0] submit_entry;
  logic [    ENTRY_W-1:0] head_entry;
  logic [    ENTRY_W-1:0] slot_entry        [QUEUE_DEPTH];
  logic [ `CHV_TAG_W-1:0] slot_tag          [QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] slot_aborted;

  assign submit_entry = {
    dut.max_iter_reg,
    dut.trial_iter_reg,
    dut.depth_reg,
    dut.k_reg,
    dut.budget_reg,
    dut.window_reg,
    dut.norm_reg,
    dut.prior_buf_reg,
    dut.seed_reg,
    dut.submit_err
  };

  assign head_entry = {
    jobq_head_max_iter,
    jobq_head_trial_iter,
    jobq_head_depth,
    jobq_head_k,
    jobq_head_budget,
    jobq_head_window,
    jobq_head_norm,
    jobq_head_prior_buf,
    jobq_head_seed,
    jobq_head_err
  };

  // copy each slot with a constant index, because the reader refuses a variable index into a
  // memory of another module
  for (genvar slot = 0; slot < QUEUE_DEPTH; slot++) begin : g_slot
    assign slot_entry[slot] = {
      dut.queue_max_iter[slot],
      dut.queue_trial_iter[slot],
      dut.queue_depth[slot],
      dut.queue_k[slot],
      dut.queue_budget[slot],
      dut.queue_window[slot],
      dut.queue_norm[slot],
      dut.queue_prior_buf[slot],
      dut.queue_seed[slot],
      dut.queue_err[slot]
    };
    assign slot_tag[slot] = dut.queue_tag[slot];
    assign slot_aborted[slot] = dut.queue_aborted[slot];
  end

  assign pop = job_start & jobq_valid;
  assign watch_push = jobq_push & watch_pick & (watch_state == WATCH_IDLE);
  assign watch_pop = pop & (watch_state == WATCH_QUEUED) & (watch_ahead == 3'd0);
  assign abort_names_watch = dut.wr_abort & (dut.u_axil.wdata_reg[`CHV_TAG_W-1:0] == watch_tag);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_state <= WATCH_IDLE;
      watch_refilled <= 1'b0;
      watch_abort_named <= 1'b0;
    end else begin
      if (watch_push) begin
        watch_state <= WATCH_QUEUED;
        watch_slot  <= jobq_push_slot;
        watch_ahead <= dut.queue_count_reg - {2'b00, pop};
        watch_tag   <= jobq_push_tag;
        watch_entry <= submit_entry;
      end else if (watch_state == WATCH_QUEUED) begin
        if (watch_pop) begin
          watch_state <= WATCH_POPPED;
        end else if (pop) begin
          watch_ahead <= watch_ahead - 3'd1;
        end
        if (abort_names_watch) begin
          watch_abort_named <= 1'b1;
        end
      end else if (watch_state == WATCH_POPPED) begin
        if (jobq_push && jobq_push_slot == watch_slot) begin
          watch_refilled <= 1'b1;
        end
      end
    end
  end

  logic checking;
  logic queued;
  logic at_head;
  logic [1:0] queue_span;

  assign checking = !first_cycle && rst_n;
  assign queued = checking && (watch_state == WATCH_QUEUED);
  assign at_head = queued && (watch_ahead == 3'd0);
  assign queue_span = dut.queue_tail_reg - dut.queue_head_reg;

  // queue occupancy
  count_at_most_depth :
  assert property (@(posedge clk) !checking || dut.queue_count_reg <= QUEUE_DEPTH);

  count_matches_pointers :
  assert property (@(posedge clk) !checking || queue_span == dut.queue_count_reg[1:0]);

  valid_when_not_empty :
  assert property (@(posedge clk) !checking || jobq_valid == (dut.queue_count_reg != 3'd0));

  no_push_when_full :
  assert property (@(posedge clk) !checking || !jobq_push || dut.queue_count_reg < QUEUE_DEPTH);

  push_at_tail :
  assert property (@(posedge clk) !checking || !jobq_push ||
      jobq_push_slot == jobq_head_slot + dut.queue_count_reg[1:0]);

  // watched job stays in place
  watch_inside_queue :
  assert property (@(posedge clk) !queued || watch_ahead < dut.queue_count_reg);

  watch_slot_from_head :
  assert property (@(posedge clk) !queued || jobq_head_slot + watch_ahead[1:0] == watch_slot);

  watch_not_overwritten :
  assert property (@(posedge clk) !queued || !jobq_push || jobq_push_slot != watch_slot);

  watch_entry_kept :
  assert property (@(posedge clk) !queued ||
      (slot_tag[watch_slot] == watch_tag && slot_entry[watch_slot] == watch_entry));

  // watched job at the head
  older_jobs_first :
  assert property (@(posedge clk) !queued || watch_ahead == 3'd0 || jobq_head_slot != watch_slot);

  watch_presented :
  assert property (@(posedge clk) !at_head || (jobq_valid && jobq_head_slot == watch_slot &&
      jobq_head_tag == watch_tag && head_entry == watch_entry));

  watch_popped_once :
  assert property (@(posedge clk) !checking || watch_state != WATCH_POPPED || watch_refilled ||
      !jobq_valid || jobq_head_slot != watch_slot);

  popped_slot_free :
  assert property (@(posedge clk) !checking || watch_state != WATCH_POPPED || watch_refilled ||
      {1'b0, watch_slot - jobq_head_slot} >= dut.queue_count_reg);

  // aborted flag
  abort_flag_named :
  assert property (@(posedge clk) !queued || !slot_aborted[watch_slot] || watch_abort_named);

  deferred_abort_named :
  assert property (@(posedge clk) !queued || !dut.abort_defer_reg ||
      dut.abort_tag_reg != watch_tag || watch_abort_named);

  // reachability
  watch_popped_cover :
  cover property (@(posedge clk) checking && watch_pop && jobq_head_err == `CHV_ERR_NONE);

  watch_last_of_full_queue_cover :
  cover property (@(posedge clk) queued && watch_ahead == 3'd3 && dut.queue_count_reg == 3'd4);

  watch_aborted_at_head_cover :
  cover property (@(posedge clk) at_head && jobq_head_aborted);

  refilled_slot_cover :
  cover property (@(posedge clk) checking && watch_refilled && jobq_valid &&
      jobq_head_slot == watch_slot);

endmodule

`default_nettype wire
