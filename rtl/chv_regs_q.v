`include "chv_defs.vh"

module chv_regs_q #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire [`CHV_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                        s_axil_awvalid,
    output wire                        s_axil_awready,
    input  wire [                31:0] s_axil_wdata,
    input  wire [                 3:0] s_axil_wstrb,
    input  wire                        s_axil_wvalid,
    output wire                        s_axil_wready,
    output wire [                 1:0] s_axil_bresp,
    output wire                        s_axil_bvalid,
    input  wire                        s_axil_bready,
    input  wire [`CHV_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                        s_axil_arvalid,
    output wire                        s_axil_arready,
    output wire [                31:0] s_axil_rdata,
    output wire [                 1:0] s_axil_rresp,
    output wire                        s_axil_rvalid,
    input  wire                        s_axil_rready,

    // code commit
    output wire                  commit_req,
    output wire [          12:0] commit_n,
    output wire [          11:0] commit_m,
    output wire [           9:0] commit_w,
    input  wire                  commit_done,
    input  wire [           1:0] code_state,
    input  wire [`CHV_ERR_W-1:0] code_err,
    input  wire [           9:0] code_err_row,
    input  wire [           7:0] code_err_index,
    output wire                  jobs_active,
    output wire [           1:0] prior_busy,

    // job queue
    output wire                      jobq_valid,
    output wire [    `CHV_TAG_W-1:0] jobq_head_tag,
    output wire [   `CHV_ITER_W-1:0] jobq_head_max_iter,
    output wire [   `CHV_ITER_W-1:0] jobq_head_trial_iter,
    output wire [  `CHV_DEPTH_W-1:0] jobq_head_depth,
    output wire [      `CHV_K_W-1:0] jobq_head_k,
    output wire [ `CHV_BUDGET_W-1:0] jobq_head_budget,
    output wire [               3:0] jobq_head_window,
    output wire [               1:0] jobq_head_norm,
    output wire                      jobq_head_prior_buf,
    output wire [   `CHV_LFSR_W-1:0] jobq_head_seed,
    output wire [    `CHV_ERR_W-1:0] jobq_head_err,
    output wire                      jobq_head_aborted,
    output wire [               1:0] jobq_head_slot,
    output wire                      jobq_push,
    output wire [               1:0] jobq_push_slot,
    output wire [    `CHV_TAG_W-1:0] jobq_push_tag,
    output wire                      jobq_push_wait,
    output wire                      abort_queued,
    output wire [               1:0] abort_slot,
    output wire                      abort_run,
    output wire [`CHV_TIMEOUT_W-1:0] synd_timeout,

    // running job and results
    input wire                     job_start,
    input wire                     run_active,
    input wire                     run_decoding,
    input wire [   `CHV_TAG_W-1:0] run_tag,
    input wire                     run_prior_buf,
    input wire                     result_busy,
    input wire                     result_done,
    input wire [   `CHV_TAG_W-1:0] result_tag,
    input wire [`CHV_STATUS_W-1:0] result_status,
    input wire [   `CHV_ERR_W-1:0] result_err,
    input wire                     stray_pulse,

    // performance
    input wire                             perf_sweep,
    input wire [    $clog2(2*W_MAX+2)-1:0] perf_cycles,
    input wire [$clog2(LANES*W_MAX+1)-1:0] perf_slots,

    output wire irq
);

  localparam PERF_CYCLES_W = $clog2(2 * W_MAX + 2);
  localparam PERF_SLOTS_W = $clog2(LANES * W_MAX + 1);
  localparam QUEUE_DEPTH = `CHV_JOBQ_DEPTH;
  localparam QUEUE_PTR_W = 2;
  localparam QUEUE_COUNT_W = 3;
  localparam COMPL_DEPTH = `CHV_COMPLQ_DEPTH;
  localparam COMPL_PTR_W = 3;
  localparam COMPL_COUNT_W = 4;
  localparam COMPL_W = `CHV_ERR_W + `CHV_STATUS_W + `CHV_TAG_W;
  localparam CNT_W = 32;

  localparam [`CHV_ITER_W-1:0] JOB_ITER_RESET = 8'd20;
  localparam [3:0] JOB_WINDOW_RESET = 4'd8;

  // register fields
  localparam REG_INDEX_W = `CHV_AXIL_ADDR_W - 2;
  localparam WDATA_W = 24;

  // register file
  reg  [              12:0] code_n_reg;
  reg  [              11:0] code_m_reg;
  reg                       commit_wait_reg;
  reg                       commit_refused_reg;
  reg  [   `CHV_ITER_W-1:0] max_iter_reg;
  reg  [   `CHV_ITER_W-1:0] trial_iter_reg;
  reg  [  `CHV_DEPTH_W-1:0] depth_reg;
  reg  [      `CHV_K_W-1:0] k_reg;
  reg  [               3:0] window_reg;
  reg  [ `CHV_BUDGET_W-1:0] budget_reg;
  reg  [               1:0] norm_reg;
  reg                       prior_buf_reg;
  reg  [   `CHV_LFSR_W-1:0] seed_reg;
  reg  [`CHV_TIMEOUT_W-1:0] synd_timeout_reg;
  reg  [    `CHV_IRQ_W-1:0] irq_status_reg;
  reg  [    `CHV_IRQ_W-1:0] irq_enable_reg;

  // job queue
  reg  [    `CHV_TAG_W-1:0] queue_tag          [0:QUEUE_DEPTH-1];
  reg  [   `CHV_ITER_W-1:0] queue_max_iter     [0:QUEUE_DEPTH-1];
  reg  [   `CHV_ITER_W-1:0] queue_trial_iter   [0:QUEUE_DEPTH-1];
  reg  [  `CHV_DEPTH_W-1:0] queue_depth        [0:QUEUE_DEPTH-1];
  reg  [      `CHV_K_W-1:0] queue_k            [0:QUEUE_DEPTH-1];
  reg  [ `CHV_BUDGET_W-1:0] queue_budget       [0:QUEUE_DEPTH-1];
  reg  [               3:0] queue_window       [0:QUEUE_DEPTH-1];
  reg  [               1:0] queue_norm         [0:QUEUE_DEPTH-1];
  reg  [   `CHV_LFSR_W-1:0] queue_seed         [0:QUEUE_DEPTH-1];
  reg  [    `CHV_ERR_W-1:0] queue_err          [0:QUEUE_DEPTH-1];
  reg  [   QUEUE_DEPTH-1:0] queue_prior_buf;
  reg  [   QUEUE_DEPTH-1:0] queue_aborted;
  reg  [   QUEUE_PTR_W-1:0] queue_head_reg;
  reg  [   QUEUE_PTR_W-1:0] queue_tail_reg;
  reg  [ QUEUE_COUNT_W-1:0] queue_count_reg;

  // completion queue
  reg  [       COMPL_W-1:0] compl_record       [0:COMPL_DEPTH-1];
  reg  [   COMPL_PTR_W-1:0] compl_head_reg;
  reg  [   COMPL_PTR_W-1:0] compl_tail_reg;
  reg  [ COMPL_COUNT_W-1:0] compl_count_reg;

  // counters
  reg  [         CNT_W-1:0] cnt_jobs_reg;
  reg  [         CNT_W-1:0] cnt_failed_reg;
  reg  [         CNT_W-1:0] cnt_stray_reg;
  reg  [         CNT_W-1:0] cnt_refused_reg;
  reg  [         CNT_W-1:0] perf_sweeps_reg;
  reg  [         CNT_W-1:0] perf_cycles_reg;
  reg  [         CNT_W-1:0] perf_slots_reg;

  // deferred abort
  reg                       abort_defer_reg;
  reg  [    `CHV_TAG_W-1:0] abort_tag_reg;

  // s_axil front end
  wire                      read_do;
  wire [   REG_INDEX_W-1:0] raddr;
  reg  [              31:0] read_value;
  wire                      read_error;
  wire                      write_do;
  wire [   REG_INDEX_W-1:0] waddr;
  wire [       WDATA_W-1:0] wdata;
  wire                      write_error;

  chv_axil_slave #(
      .ADDR_W (`CHV_AXIL_ADDR_W),
      .WDATA_W(WDATA_W)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .rd_en         (read_do),
      .rd_index      (raddr),
      .rd_data       (read_value),
      .rd_error      (read_error),
      .wr_en         (write_do),
      .wr_index      (waddr),
      .wr_data       (wdata),
      .wr_error      (write_error)
  );

  // address decode
  function automatic is_mapped;
    input [REG_INDEX_W-1:0] index;
    begin
      is_mapped = ({index, 2'b00} <= `CHV_REG_CODE_ERR_LOC) ||
          (({index, 2'b00} >= `CHV_REG_JOB_ITER) && ({index, 2'b00} <= `CHV_REG_CNT_CLEAR));
    end
  endfunction

  function automatic is_reg;
    input [REG_INDEX_W-1:0] index;
    input [`CHV_AXIL_ADDR_W-1:0] offset;
    begin
      is_reg = ({index, 2'b00} == offset);
    end
  endfunction

  assign read_error  = ~is_mapped(raddr);
  assign write_error = ~is_mapped(waddr);

  // write strobes
  wire wr_code_n;
  wire wr_code_m;
  wire wr_commit;
  wire wr_job_iter;
  wire wr_job_search;
  wire wr_job_budget;
  wire wr_job_misc;
  wire wr_job_seed;
  wire wr_submit;
  wire wr_abort;
  wire wr_synd_timeout;
  wire wr_irq_status;
  wire wr_irq_enable;
  wire wr_cnt_clear;

  assign wr_code_n = write_do & is_reg(waddr, `CHV_REG_CODE_N);
  assign wr_code_m = write_do & is_reg(waddr, `CHV_REG_CODE_M);
  assign wr_commit = write_do & is_reg(waddr, `CHV_REG_CODE_COMMIT);
  assign wr_job_iter = write_do & is_reg(waddr, `CHV_REG_JOB_ITER);
  assign wr_job_search = write_do & is_reg(waddr, `CHV_REG_JOB_SEARCH);
  assign wr_job_budget = write_do & is_reg(waddr, `CHV_REG_JOB_BUDGET);
  assign wr_job_misc = write_do & is_reg(waddr, `CHV_REG_JOB_MISC);
  assign wr_job_seed = write_do & is_reg(waddr, `CHV_REG_JOB_SEED);
  assign wr_submit = write_do & is_reg(waddr, `CHV_REG_JOB_SUBMIT);
  assign wr_abort = write_do & is_reg(waddr, `CHV_REG_ABORT);
  assign wr_synd_timeout = write_do & is_reg(waddr, `CHV_REG_SYND_TIMEOUT);
  assign wr_irq_status = write_do & is_reg(waddr, `CHV_REG_IRQ_STATUS);
  assign wr_irq_enable = write_do & is_reg(waddr, `CHV_REG_IRQ_ENABLE);
  assign wr_cnt_clear = write_do & is_reg(waddr, `CHV_REG_CNT_CLEAR);

  // commit request
  wire pass_running;
  wire commit_refused;

  assign pass_running = commit_wait_reg | (code_state == `CHV_CODE_CHECKING);
  assign commit_refused = wr_commit & (jobs_active | pass_running);
  assign commit_req = wr_commit & ~commit_refused;
  assign commit_n = code_n_reg;
  assign commit_m = code_m_reg;
  assign commit_w = wdata[9:0];

  // submit checks
  wire                  queue_full;
  wire                  queue_empty;
  wire                  search_on;
  wire                  settings_bad;
  wire [`CHV_ERR_W-1:0] submit_err;
  wire                  submit_refused;

  assign queue_full = (queue_count_reg == QUEUE_DEPTH);
  assign queue_empty = (queue_count_reg == 0);
  assign search_on = (depth_reg != 0) & (k_reg != 0) & (budget_reg != 0);
  assign settings_bad = (max_iter_reg == 0) | (window_reg == 0) |
      (window_reg > `CHV_HIST) | (depth_reg > SNAPSHOTS) | (k_reg > `CHV_K_MAX) |
      (search_on & (trial_iter_reg == 0));
  assign submit_err = (code_state == `CHV_CODE_FAILED) ? code_err :
      (code_state != `CHV_CODE_COMMITTED) ? `CHV_ERR_NOT_COMMITTED :
      settings_bad ? `CHV_ERR_SETTINGS : `CHV_ERR_NONE;
  assign submit_refused = wr_submit & queue_full;

  assign jobq_push = wr_submit & ~queue_full;
  assign jobq_push_slot = queue_tail_reg;
  assign jobq_push_tag = wdata[`CHV_TAG_W-1:0];
  assign jobq_push_wait = (submit_err == `CHV_ERR_NONE);

  assign jobs_active = ~queue_empty | run_active | wr_submit;

  // prior buffers in use
  reg [1:0] queue_prior_busy;
  reg [QUEUE_PTR_W-1:0] busy_slot;
  integer busy_age;

  always @* begin
    queue_prior_busy = 2'b00;
    busy_slot = queue_head_reg;
    for (busy_age = 0; busy_age < QUEUE_DEPTH; busy_age = busy_age + 1) begin
      busy_slot = queue_head_reg + busy_age[QUEUE_PTR_W-1:0];
      if (busy_age < queue_count_reg) begin
        queue_prior_busy[queue_prior_buf[busy_slot]] = 1'b1;
      end
    end
  end

  assign prior_busy[0] = queue_prior_busy[0] | (run_active & ~run_prior_buf) |
      (jobq_push & ~prior_buf_reg);
  assign prior_busy[1] = queue_prior_busy[1] | (run_active & run_prior_buf) |
      (jobq_push & prior_buf_reg);

  // head outputs
  assign jobq_valid = ~queue_empty;
  assign jobq_head_slot = queue_head_reg;
  assign jobq_head_tag = queue_tag[queue_head_reg];
  assign jobq_head_max_iter = queue_max_iter[queue_head_reg];
  assign jobq_head_trial_iter = queue_trial_iter[queue_head_reg];
  assign jobq_head_depth = queue_depth[queue_head_reg];
  assign jobq_head_k = queue_k[queue_head_reg];
  assign jobq_head_budget = queue_budget[queue_head_reg];
  assign jobq_head_window = queue_window[queue_head_reg];
  assign jobq_head_norm = queue_norm[queue_head_reg];
  assign jobq_head_prior_buf = queue_prior_buf[queue_head_reg];
  assign jobq_head_seed = queue_seed[queue_head_reg];
  assign jobq_head_err = queue_err[queue_head_reg];
  assign jobq_head_aborted = queue_aborted[queue_head_reg];

  // abort routing
  // An abort that meets job_start is resolved one cycle later, once the
  // popped job shows up as run_tag, because the head slot is freed at that edge.
  wire                      abort_now;
  wire    [ `CHV_TAG_W-1:0] abort_tag;
  wire                      abort_hits_run;
  reg                       abort_hit;
  reg     [QUEUE_PTR_W-1:0] abort_hit_slot;
  reg     [QUEUE_PTR_W-1:0] age_slot;
  integer                   age;

  assign abort_now = (wr_abort & ~job_start) | abort_defer_reg;
  assign abort_tag = abort_defer_reg ? abort_tag_reg : wdata[`CHV_TAG_W-1:0];
  assign abort_hits_run = run_decoding & (run_tag == abort_tag);

  always @* begin
    abort_hit = 1'b0;
    abort_hit_slot = queue_head_reg;
    age_slot = queue_head_reg;
    for (age = QUEUE_DEPTH - 1; age >= 0; age = age - 1) begin
      age_slot = queue_head_reg + age[QUEUE_PTR_W-1:0];
      if ((age < queue_count_reg) && (queue_tag[age_slot] == abort_tag)) begin
        abort_hit = 1'b1;
        abort_hit_slot = age_slot;
      end
    end
  end

  assign abort_run = abort_now & abort_hits_run;
  assign abort_queued = abort_now & ~abort_hits_run & abort_hit & ~queue_aborted[abort_hit_slot];
  assign abort_slot = abort_hit_slot;
  assign synd_timeout = synd_timeout_reg;

  // completion queue
  wire               compl_full;
  wire               compl_empty;
  wire               compl_pop;
  wire               compl_push;
  wire               compl_lost;
  wire [COMPL_W-1:0] compl_head;

  assign compl_full  = (compl_count_reg == COMPL_DEPTH);
  assign compl_empty = (compl_count_reg == 0);
  assign compl_pop   = read_do & is_reg(raddr, `CHV_REG_COMPL) & ~compl_empty;
  assign compl_lost  = result_done & compl_full & ~compl_pop;
  assign compl_push  = result_done & ~compl_lost;
  assign compl_head  = compl_record[compl_head_reg];

  // interrupt events
  wire [`CHV_IRQ_W-1:0] irq_set;

  assign irq_set[`CHV_IRQ_DONE] = result_done;
  assign irq_set[`CHV_IRQ_COMMIT] = commit_done;
  assign irq_set[`CHV_IRQ_ERROR] = result_done & (result_status != `CHV_ST_SUCCESS);
  assign irq_set[`CHV_IRQ_REFUSED] = commit_refused | submit_refused;
  assign irq_set[`CHV_IRQ_COMPL_OVF] = compl_lost;
  assign irq = |(irq_status_reg & irq_enable_reg);

  // read data
  wire [`CHV_ERR_W-1:0] status_err;
  wire code_failed;

  assign code_failed = (code_state == `CHV_CODE_FAILED);
  assign status_err = code_failed ? code_err :
      (code_state == `CHV_CODE_NONE) ? `CHV_ERR_NOT_COMMITTED : `CHV_ERR_NONE;

  always @* begin
    read_value = 32'd0;
    case ({
      raddr, 2'b00
    })
      `CHV_REG_ID: read_value = `CHV_ID_VALUE;
      `CHV_REG_BUILD0: read_value = {M_MAX[15:0], N_MAX[15:0]};
      `CHV_REG_BUILD1: read_value = {4'd0, SNAPSHOTS[3:0], LANES[7:0], E_MAX[15:0]};
      `CHV_REG_BUILD2: begin
        read_value[15:0]  = W_MAX[15:0];
        read_value[23:16] = `CHV_K_MAX;
        read_value[27:24] = `CHV_HIST;
        read_value[31:28] = QUEUE_DEPTH[3:0];
      end
      `CHV_REG_CODE_N: read_value[12:0] = code_n_reg;
      `CHV_REG_CODE_M: read_value[11:0] = code_m_reg;
      `CHV_REG_CODE_STATUS: begin
        read_value[1:0] = code_state;
        read_value[8] = commit_refused_reg;
        read_value[23:16] = status_err;
      end
      `CHV_REG_CODE_ERR_LOC: begin
        if (code_failed) begin
          read_value[9:0]   = code_err_row;
          read_value[23:16] = code_err_index;
        end
      end
      `CHV_REG_JOB_ITER: read_value[15:0] = {trial_iter_reg, max_iter_reg};
      `CHV_REG_JOB_SEARCH: begin
        read_value[2:0]   = depth_reg;
        read_value[12:8]  = k_reg;
        read_value[19:16] = window_reg;
      end
      `CHV_REG_JOB_BUDGET: read_value[15:0] = budget_reg;
      `CHV_REG_JOB_MISC: begin
        read_value[1:0] = norm_reg;
        read_value[8]   = prior_buf_reg;
      end
      `CHV_REG_JOB_SEED: read_value[15:0] = seed_reg;
      `CHV_REG_SYND_TIMEOUT: read_value[23:0] = synd_timeout_reg;
      `CHV_REG_STATUS: begin
        read_value[2:0] = queue_count_reg;
        read_value[4]   = queue_full;
        read_value[5]   = run_decoding;
        read_value[6]   = result_busy;
        read_value[7]   = ~queue_empty | run_active;
      end
      `CHV_REG_IRQ_STATUS: read_value[`CHV_IRQ_W-1:0] = irq_status_reg;
      `CHV_REG_IRQ_ENABLE: read_value[`CHV_IRQ_W-1:0] = irq_enable_reg;
      `CHV_REG_COMPL: begin
        if (!compl_empty) begin
          read_value[31] = 1'b1;
          read_value[23:16] = compl_head[COMPL_W-1-:`CHV_ERR_W];
          read_value[11:8] = compl_head[`CHV_TAG_W+:`CHV_STATUS_W];
          read_value[7:0] = compl_head[`CHV_TAG_W-1:0];
        end
      end
      `CHV_REG_CNT_JOBS: read_value = cnt_jobs_reg;
      `CHV_REG_CNT_FAILED: read_value = cnt_failed_reg;
      `CHV_REG_CNT_STRAY: read_value = cnt_stray_reg;
      `CHV_REG_CNT_REFUSED: read_value = cnt_refused_reg;
      `CHV_REG_PERF_SWEEPS: read_value = perf_sweeps_reg;
      `CHV_REG_PERF_CYCLES: read_value = perf_cycles_reg;
      `CHV_REG_PERF_SLOTS: read_value = perf_slots_reg;
      default: read_value = 32'd0;
    endcase
  end

  // register file
  always @(posedge clk) begin
    if (!rst_n) begin
      code_n_reg <= 13'd0;
      code_m_reg <= 12'd0;
      max_iter_reg <= JOB_ITER_RESET;
      trial_iter_reg <= {`CHV_ITER_W{1'b0}};
      depth_reg <= {`CHV_DEPTH_W{1'b0}};
      k_reg <= {`CHV_K_W{1'b0}};
      window_reg <= JOB_WINDOW_RESET;
      budget_reg <= {`CHV_BUDGET_W{1'b0}};
      norm_reg <= 2'd0;
      prior_buf_reg <= 1'b0;
      seed_reg <= {`CHV_LFSR_W{1'b0}};
      synd_timeout_reg <= {`CHV_TIMEOUT_W{1'b0}};
      irq_enable_reg <= {`CHV_IRQ_W{1'b0}};
    end else begin
      if (wr_code_n) begin
        code_n_reg <= wdata[12:0];
      end
      if (wr_code_m) begin
        code_m_reg <= wdata[11:0];
      end
      if (wr_job_iter) begin
        max_iter_reg   <= wdata[7:0];
        trial_iter_reg <= wdata[15:8];
      end
      if (wr_job_search) begin
        depth_reg <= wdata[2:0];
        k_reg <= wdata[12:8];
        window_reg <= wdata[19:16];
      end
      if (wr_job_budget) begin
        budget_reg <= wdata[15:0];
      end
      if (wr_job_misc) begin
        norm_reg <= wdata[1:0];
        prior_buf_reg <= wdata[8];
      end
      if (wr_job_seed) begin
        seed_reg <= wdata[15:0];
      end
      if (wr_synd_timeout) begin
        synd_timeout_reg <= wdata[23:0];
      end
      if (wr_irq_enable) begin
        irq_enable_reg <= wdata[`CHV_IRQ_W-1:0];
      end
    end
  end

  // commit state
  always @(posedge clk) begin
    if (!rst_n) begin
      commit_wait_reg <= 1'b0;
      commit_refused_reg <= 1'b0;
    end else begin
      if (commit_req) begin
        commit_wait_reg <= 1'b1;
        commit_refused_reg <= 1'b0;
      end else if (commit_done) begin
        commit_wait_reg <= 1'b0;
      end
      if (commit_refused) begin
        commit_refused_reg <= 1'b1;
      end
    end
  end

  // interrupt status, a new event wins over a clear
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`CHV_IRQ_W{1'b0}};
    end else begin
      irq_status_reg <= (irq_status_reg & ~({`CHV_IRQ_W{wr_irq_status}} &
          wdata[`CHV_IRQ_W-1:0])) | irq_set;
    end
  end

  // job queue pointers
  wire queue_pop;

  assign queue_pop = job_start & ~queue_empty;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_head_reg  <= {QUEUE_PTR_W{1'b0}};
      queue_tail_reg  <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg <= {QUEUE_COUNT_W{1'b0}};
      queue_aborted   <= {QUEUE_DEPTH{1'b0}};
      abort_defer_reg <= 1'b0;
      abort_tag_reg   <= {`CHV_TAG_W{1'b0}};
    end else begin
      if (jobq_push) begin
        queue_tail_reg <= queue_tail_reg + 1'b1;
        queue_aborted[queue_tail_reg] <= 1'b0;
      end
      if (queue_pop) begin
        queue_head_reg <= queue_head_reg + 1'b1;
      end
      if (jobq_push && !queue_pop) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (queue_pop && !jobq_push) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end

      if (abort_now && !abort_hits_run && abort_hit) begin
        queue_aborted[abort_hit_slot] <= 1'b1;
      end

      abort_defer_reg <= wr_abort & job_start;
      if (wr_abort) begin
        abort_tag_reg <= wdata[`CHV_TAG_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (jobq_push) begin
      queue_tag[queue_tail_reg] <= wdata[`CHV_TAG_W-1:0];
      queue_max_iter[queue_tail_reg] <= max_iter_reg;
      queue_trial_iter[queue_tail_reg] <= trial_iter_reg;
      queue_depth[queue_tail_reg] <= depth_reg;
      queue_k[queue_tail_reg] <= k_reg;
      queue_budget[queue_tail_reg] <= budget_reg;
      queue_window[queue_tail_reg] <= window_reg;
      queue_norm[queue_tail_reg] <= norm_reg;
      queue_prior_buf[queue_tail_reg] <= prior_buf_reg;
      queue_seed[queue_tail_reg] <= seed_reg;
      queue_err[queue_tail_reg] <= submit_err;
    end
  end

  // completion queue pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      compl_head_reg  <= {COMPL_PTR_W{1'b0}};
      compl_tail_reg  <= {COMPL_PTR_W{1'b0}};
      compl_count_reg <= {COMPL_COUNT_W{1'b0}};
    end else begin
      if (compl_push) begin
        compl_tail_reg <= compl_tail_reg + 1'b1;
      end
      if (compl_pop) begin
        compl_head_reg <= compl_head_reg + 1'b1;
      end
      if (compl_push && !compl_pop) begin
        compl_count_reg <= compl_count_reg + 1'b1;
      end else if (compl_pop && !compl_push) begin
        compl_count_reg <= compl_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (compl_push) begin
      compl_record[compl_tail_reg] <= {result_err, result_status, result_tag};
    end
  end

  // counters, a clear wins over a count in the same cycle
  // the refusal select comes after the increment, because the submit checks reach it late
  always @(posedge clk) begin
    if (!rst_n || wr_cnt_clear) begin
      cnt_jobs_reg <= {CNT_W{1'b0}};
      cnt_failed_reg <= {CNT_W{1'b0}};
      cnt_stray_reg <= {CNT_W{1'b0}};
      cnt_refused_reg <= {CNT_W{1'b0}};
      perf_sweeps_reg <= {CNT_W{1'b0}};
      perf_cycles_reg <= {CNT_W{1'b0}};
      perf_slots_reg <= {CNT_W{1'b0}};
    end else begin
      cnt_jobs_reg <= cnt_jobs_reg + {{(CNT_W - 1) {1'b0}}, irq_set[`CHV_IRQ_DONE]};
      cnt_failed_reg <= cnt_failed_reg + {{(CNT_W - 1) {1'b0}}, irq_set[`CHV_IRQ_ERROR]};
      cnt_stray_reg <= cnt_stray_reg + {{(CNT_W - 1) {1'b0}}, stray_pulse};
      cnt_refused_reg <= irq_set[`CHV_IRQ_REFUSED] ? cnt_refused_reg + 1'b1 : cnt_refused_reg;
      if (perf_sweep) begin
        perf_sweeps_reg <= perf_sweeps_reg + 1'b1;
        perf_cycles_reg <= perf_cycles_reg + {{(CNT_W - PERF_CYCLES_W) {1'b0}}, perf_cycles};
        perf_slots_reg  <= perf_slots_reg + {{(CNT_W - PERF_SLOTS_W) {1'b0}}, perf_slots};
      end
    end
  end

endmodule
