`include "chv_defs.vh"

module chv_bt #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    input wire clk,
    input wire rst_n,

    // committed code
    input wire [$clog2(N_MAX+1)-1:0] code_n,
    input wire [$clog2(W_MAX+1)-1:0] code_w,

    // job queue head
    input  wire                     jobq_valid,
    input  wire [   `CHV_TAG_W-1:0] jobq_head_tag,
    input  wire [  `CHV_ITER_W-1:0] jobq_head_max_iter,
    input  wire [  `CHV_ITER_W-1:0] jobq_head_trial_iter,
    input  wire [ `CHV_DEPTH_W-1:0] jobq_head_depth,
    input  wire [     `CHV_K_W-1:0] jobq_head_k,
    input  wire [`CHV_BUDGET_W-1:0] jobq_head_budget,
    input  wire [              3:0] jobq_head_window,
    input  wire [              1:0] jobq_head_norm,
    input  wire                     jobq_head_prior_buf,
    input  wire [  `CHV_LFSR_W-1:0] jobq_head_seed,
    input  wire [   `CHV_ERR_W-1:0] jobq_head_err,
    input  wire                     jobq_head_aborted,
    input  wire                     head_synd_ready,
    input  wire [   `CHV_ERR_W-1:0] head_synd_err,
    input  wire                     head_synd_buf,
    output wire                     job_start,
    input  wire                     abort_run,

    // running job
    output wire                  run_active,
    output wire                  run_decoding,
    output wire [`CHV_TAG_W-1:0] run_tag,
    output wire                  run_prior_buf,
    output wire [           1:0] job_norm,
    output wire [           3:0] job_window,
    output wire                  job_synd_buf,
    output wire                  synd_release,

    // row pipeline
    output wire                       pipe_adv_front,
    output wire                       pipe_adv_back,
    input  wire                       rd_stall,
    output wire                       is_valid,
    output wire [  $clog2(W_MAX)-1:0] is_row,
    output wire                       de_valid,
    output wire [  $clog2(W_MAX)-1:0] de_row,
    input  wire [$clog2(LANES+1)-1:0] de_slots,
    output wire                       rd_valid,
    output wire [  $clog2(W_MAX)-1:0] rd_row,
    output wire                       rd_zero_r,
    output wire                       rd_parity,
    output wire                       sc_valid,
    output wire                       wb_valid,
    output wire [  $clog2(W_MAX)-1:0] wb_row,
    output wire                       wb_parity,
    output wire                       pa_valid,
    output wire                       pa_parity,
    output wire                       pa_last_row,
    output wire                       os_valid,

    // sweep summary
    input wire                sum_valid,
    input wire [`CHV_U_W-1:0] sum_unsat,
    input wire [`CHV_U_W-1:0] sum_late,
    input wire [`CHV_U_W-1:0] sum_exact,

    // initialization and copies
    output wire                           prior_rd_en,
    output wire [$clog2(N_MAX/LANES)-1:0] prior_rd_row,
    output wire                           init_wr_en,
    output wire [$clog2(N_MAX/LANES)-1:0] init_wr_row,
    output wire                           copy_last,
    output wire                           copy_best_post,
    output wire                           copy_best_last,

    // result handover
    output wire                     res_valid,
    input  wire                     res_ready,
    output wire [   `CHV_TAG_W-1:0] res_tag,
    output wire [`CHV_STATUS_W-1:0] res_status,
    output wire                     res_corr,
    output wire [   `CHV_ERR_W-1:0] res_err,
    output wire [  `CHV_ITER_W-1:0] res_iters,
    output wire [`CHV_BUDGET_W-1:0] res_trials,
    output wire [     `CHV_U_W-1:0] res_best_u,
    output wire [`CHV_SWEEPS_W-1:0] res_sweeps,
    input  wire                     result_done,

    // performance
    output wire                       perf_sweep,
    output wire                       perf_cycle,
    output wire [$clog2(LANES+1)-1:0] perf_slots
);

  `include "chv_params.vh"

  localparam SLOTS_W = $clog2(LANES + 1);
  localparam INIT_W = BROW_W + 1;
  localparam MIN_W = `CHV_U_W + 1;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_INIT = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_RESULT = 3'd3;
  localparam [2:0] ST_SEND = 3'd4;

  reg  [              2:0] state_reg;

  // job settings
  reg  [   `CHV_TAG_W-1:0] tag_reg;
  reg  [  `CHV_ITER_W-1:0] max_iter_reg;
  reg  [              1:0] norm_reg;
  reg  [              3:0] window_reg;
  reg                      prior_buf_reg;
  reg                      synd_buf_reg;

  // initialization
  reg  [       INIT_W-1:0] init_row_reg;
  reg                      init_wr_en_reg;
  reg  [       BROW_W-1:0] init_wr_row_reg;

  // sweep bookkeeping
  reg  [  `CHV_ITER_W-1:0] iter_reg;
  reg  [`CHV_SWEEPS_W-1:0] sweeps_reg;
  reg  [        MIN_W-1:0] min_u_reg;
  reg                      pass_reg;
  reg                      abort_pending_reg;
  reg                      release_reg;

  // result
  reg  [`CHV_STATUS_W-1:0] res_status_reg;
  reg                      res_corr_reg;
  reg  [   `CHV_ERR_W-1:0] res_err_reg;
  reg  [  `CHV_ITER_W-1:0] res_iters_reg;
  reg  [     `CHV_U_W-1:0] res_best_u_reg;

  // search settings, read once the search controller is added
  wire                     unused_search;

  assign unused_search = ^{jobq_head_trial_iter, jobq_head_depth, jobq_head_k,
      jobq_head_budget, jobq_head_seed};

  // job start
  wire                  head_ready;
  wire                  start_decode;
  wire [`CHV_ERR_W-1:0] start_err;

  assign head_ready = (jobq_head_err != `CHV_ERR_NONE) | jobq_head_aborted |
      (head_synd_err != `CHV_ERR_NONE) | head_synd_ready;
  assign job_start = (state_reg == ST_IDLE) & jobq_valid & head_ready;
  assign start_err = (jobq_head_err != `CHV_ERR_NONE) ? jobq_head_err : head_synd_err;
  assign start_decode = (start_err == `CHV_ERR_NONE) & ~jobq_head_aborted;

  // initialization
  wire [INIT_W-1:0] init_rows;
  wire              init_last;
  wire              abort_now;

  assign init_rows = code_n[N_W-1:BANK_W] + {{(INIT_W - 1) {1'b0}}, |code_n[BANK_W-1:0]};
  assign prior_rd_en = (state_reg == ST_INIT) & ~abort_run;
  assign prior_rd_row = init_row_reg[BROW_W-1:0];
  assign init_last = prior_rd_en & (init_row_reg == init_rows - 1'b1);
  assign init_wr_en = init_wr_en_reg;
  assign init_wr_row = init_wr_row_reg;
  assign abort_now = abort_pending_reg | abort_run;

  // sweep decision
  wire                   running;
  wire                   sweep_sum;
  wire                   pass_sum;
  wire                   unsat_zero;
  wire                   exact_zero;
  wire [      MIN_W-1:0] sweep_u;
  wire                   last_sweep;
  wire                   exact_hit;
  wire                   fast_hit;
  wire                   new_min;
  wire                   need_pass;
  wire                   sweep_success;
  wire                   sweep_end;
  wire                   pass_success;
  wire                   decide_go;
  wire                   job_end;
  wire                   job_success;
  wire [      MIN_W-1:0] min_u_next;
  wire [`CHV_ITER_W-1:0] end_iters;

  assign running = (state_reg == ST_RUN);
  assign sweep_sum = running & sum_valid & ~pass_reg;
  assign pass_sum = running & sum_valid & pass_reg;
  assign unsat_zero = (sum_unsat == {`CHV_U_W{1'b0}}) & (sum_late == {`CHV_U_W{1'b0}});
  assign exact_zero = (sum_exact == {`CHV_U_W{1'b0}});
  assign sweep_u = {1'b0, sum_unsat} + {1'b0, sum_late};
  assign last_sweep = (iter_reg + 1'b1 == max_iter_reg);

  assign exact_hit = (iter_reg != {`CHV_ITER_W{1'b0}}) & exact_zero;
  assign fast_hit = ~exact_hit & unsat_zero;
  assign new_min = ~exact_hit & ~fast_hit & (sweep_u < min_u_reg);
  assign sweep_success = exact_hit | fast_hit;
  assign need_pass = ~sweep_success & last_sweep & (sum_late != {`CHV_U_W{1'b0}});
  assign sweep_end = sweep_success | abort_now | last_sweep;
  assign pass_success = exact_zero;

  assign decide_go = sweep_sum & ~sweep_end;
  assign job_end = (sweep_sum & sweep_end & ~(need_pass & ~abort_now)) | pass_sum;
  assign job_success = (sweep_sum & sweep_success) | (pass_sum & pass_success);
  assign min_u_next = (sweep_sum & new_min) ? sweep_u : min_u_reg;
  assign end_iters = (sweep_sum & exact_hit) ? iter_reg : sweep_sum ? iter_reg + 1'b1 : iter_reg;

  assign copy_last = sweep_sum;
  assign copy_best_post = sweep_sum & (fast_hit | new_min);
  assign copy_best_last = (sweep_sum & exact_hit) | (pass_sum & pass_success);

  // row pipeline
  wire sweep_start;
  wire pass_start;
  wire drop;
  wire is_parity;
  wire de_parity;

  assign sweep_start = init_last;
  assign pass_start = sweep_sum & need_pass & ~abort_now;
  assign drop = job_end | ((state_reg == ST_INIT) & abort_run);

  chv_bt_pipe #(
      .ROW_W(ROW_W),
      .W_W  (W_W)
  ) u_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .code_w        (code_w),
      .sweep_start   (sweep_start),
      .sweep_limit   (max_iter_reg),
      .pass_start    (pass_start),
      .decide_go     (decide_go),
      .decide_any    (sum_valid),
      .drop          (drop),
      .rd_stall      (rd_stall),
      .pipe_adv_front(pipe_adv_front),
      .pipe_adv_back (pipe_adv_back),
      .is_valid      (is_valid),
      .is_row        (is_row),
      .is_parity     (is_parity),
      .de_valid      (de_valid),
      .de_row        (de_row),
      .de_parity     (de_parity),
      .rd_valid      (rd_valid),
      .rd_row        (rd_row),
      .rd_zero_r     (rd_zero_r),
      .rd_parity     (rd_parity),
      .sc_valid      (sc_valid),
      .wb_valid      (wb_valid),
      .wb_row        (wb_row),
      .wb_parity     (wb_parity),
      .pa_valid      (pa_valid),
      .pa_parity     (pa_parity),
      .pa_last_row   (pa_last_row),
      .os_valid      (os_valid)
  );

  // job state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      init_row_reg <= {INIT_W{1'b0}};
      init_wr_en_reg <= 1'b0;
      iter_reg <= {`CHV_ITER_W{1'b0}};
      sweeps_reg <= {`CHV_SWEEPS_W{1'b0}};
      min_u_reg <= {MIN_W{1'b1}};
      pass_reg <= 1'b0;
      abort_pending_reg <= 1'b0;
      release_reg <= 1'b0;
      res_status_reg <= `CHV_ST_SUCCESS;
      res_corr_reg <= 1'b0;
      res_err_reg <= `CHV_ERR_NONE;
      res_iters_reg <= {`CHV_ITER_W{1'b0}};
      res_best_u_reg <= {`CHV_U_W{1'b0}};
    end else begin
      init_wr_en_reg <= prior_rd_en;
      release_reg <= 1'b0;

      case (state_reg)
        ST_IDLE: begin
          if (job_start) begin
            init_row_reg <= {INIT_W{1'b0}};
            iter_reg <= {`CHV_ITER_W{1'b0}};
            sweeps_reg <= {`CHV_SWEEPS_W{1'b0}};
            min_u_reg <= {MIN_W{1'b1}};
            pass_reg <= 1'b0;
            abort_pending_reg <= 1'b0;
            res_corr_reg <= 1'b0;
            res_err_reg <= start_err;
            res_iters_reg <= {`CHV_ITER_W{1'b0}};
            res_best_u_reg <= {`CHV_U_W{1'b0}};
            if (start_err != `CHV_ERR_NONE) begin
              res_status_reg <= `CHV_ST_REJECTED;
            end else begin
              res_status_reg <= `CHV_ST_ABORTED;
            end
            if (start_decode) begin
              state_reg <= ST_INIT;
            end else begin
              state_reg   <= ST_RESULT;
              release_reg <= 1'b1;
            end
          end
        end

        ST_INIT: begin
          init_row_reg <= init_row_reg + 1'b1;
          if (abort_run) begin
            res_status_reg <= `CHV_ST_ABORTED;
            state_reg <= ST_RESULT;
            release_reg <= 1'b1;
          end else if (init_last) begin
            state_reg <= ST_RUN;
          end
        end

        ST_RUN: begin
          if (abort_run) begin
            abort_pending_reg <= 1'b1;
          end
          if (sweep_sum) begin
            iter_reg   <= iter_reg + 1'b1;
            sweeps_reg <= sweeps_reg + 1'b1;
            min_u_reg  <= min_u_next;
          end
          if (pass_start) begin
            pass_reg <= 1'b1;
          end
          if (job_end) begin
            state_reg <= ST_RESULT;
            release_reg <= 1'b1;
            res_corr_reg <= 1'b1;
            res_iters_reg <= end_iters;
            if (job_success) begin
              res_status_reg <= `CHV_ST_SUCCESS;
              res_best_u_reg <= {`CHV_U_W{1'b0}};
            end else begin
              res_status_reg <= abort_now ? `CHV_ST_ABORTED : `CHV_ST_INVALID;
              res_best_u_reg <= min_u_next[`CHV_U_W-1:0];
            end
          end
        end

        ST_RESULT: begin
          if (res_ready) begin
            state_reg <= ST_SEND;
          end
        end

        ST_SEND: begin
          if (result_done) begin
            state_reg <= ST_IDLE;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // settings of the running job
  always @(posedge clk) begin
    if (job_start) begin
      tag_reg <= jobq_head_tag;
      max_iter_reg <= jobq_head_max_iter;
      norm_reg <= jobq_head_norm;
      window_reg <= jobq_head_window;
      prior_buf_reg <= jobq_head_prior_buf;
      synd_buf_reg <= head_synd_buf;
    end
    init_wr_row_reg <= prior_rd_row;
  end

  assign run_active = (state_reg != ST_IDLE);
  assign run_decoding = (state_reg == ST_INIT) | (state_reg == ST_RUN) | (state_reg == ST_RESULT);
  assign run_tag = tag_reg;
  assign run_prior_buf = prior_buf_reg;
  assign job_norm = norm_reg;
  assign job_window = window_reg;
  assign job_synd_buf = synd_buf_reg;
  assign synd_release = release_reg;

  // result
  assign res_valid = (state_reg == ST_RESULT);
  assign res_tag = tag_reg;
  assign res_status = res_status_reg;
  assign res_corr = res_corr_reg;
  assign res_err = res_err_reg;
  assign res_iters = res_iters_reg;
  assign res_trials = {`CHV_BUDGET_W{1'b0}};
  assign res_best_u = res_best_u_reg;
  assign res_sweeps = sweeps_reg;

  // performance
  assign perf_sweep = sweep_sum;
  assign perf_cycle = is_valid & ~is_parity;
  assign perf_slots = (de_valid & pipe_adv_front & ~de_parity) ? de_slots : {SLOTS_W{1'b0}};

endmodule
