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
    output wire                       rd_restore,
    output wire                       rd_force_en,
    output wire                       sc_valid,
    output wire                       wb_valid,
    output wire [  $clog2(W_MAX)-1:0] wb_row,
    output wire                       wb_parity,
    output wire                       pa_valid,
    output wire                       pa_parity,
    output wire                       pa_last_row,
    output wire                       os_valid,
    output wire                       os_parity,
    output wire                       os_first_row,
    output wire                       os_last_row,

    // snapshots and forcing
    output wire [LANES+(LANES/4)*(2*`CHV_MAG_W+`CHV_POS_W)-1:0] rd_snap_cs,
    output wire [                        LANES*`CHV_POST_W-1:0] rd_snap_post,
    input  wire [LANES+(LANES/4)*(2*`CHV_MAG_W+`CHV_POS_W)-1:0] wb_cs_old,
    input  wire [                        LANES*`CHV_POST_W-1:0] wb_post_old,
    output wire [                            $clog2(N_MAX)-1:0] force_var,
    output wire [                             `CHV_PRIOR_W-1:0] force_prior,
    input  wire [                       LANES*`CHV_PRIOR_W-1:0] prior_rd_data,

    // candidates
    output wire                                seed_load,
    output wire [             `CHV_LFSR_W-1:0] seed,
    output wire [                `CHV_K_W-1:0] job_k,
    output wire [               SNAPSHOTS-1:0] forced_mask,
    output wire [ SNAPSHOTS*$clog2(N_MAX)-1:0] forced_var,
    input  wire                                list_valid,
    input  wire [                `CHV_K_W-1:0] list_count,
    input  wire [`CHV_K_MAX*$clog2(N_MAX)-1:0] list_var,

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
    output wire                             perf_sweep,
    output wire [    $clog2(2*W_MAX+2)-1:0] perf_cycles,
    output wire [$clog2(LANES*W_MAX+1)-1:0] perf_slots
);

  `include "chv_params.vh"

  localparam SLOTS_W = $clog2(LANES + 1);
  localparam PERF_CYCLES_W = $clog2(2 * W_MAX + 2);
  localparam PERF_SLOTS_W = $clog2(LANES * W_MAX + 1);
  localparam INIT_W = BROW_W + 1;
  localparam SLOT_W = $clog2(SNAPSHOTS + 2);
  localparam PRIOR_W = `CHV_PRIOR_W;
  localparam [PRIOR_W-1:0] PRIOR_LOW = {1'b1, {(PRIOR_W - 1) {1'b0}}};
  localparam [PRIOR_W-1:0] PRIOR_MIN = {1'b1, {(PRIOR_W - 2) {1'b0}}, 1'b1};

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_INIT = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_RESULT = 3'd3;
  localparam [2:0] ST_SEND = 3'd4;
  localparam [2:0] ST_SEARCH = 3'd5;
  localparam [2:0] ST_PRIOR = 3'd6;
  localparam [2:0] ST_LAUNCH = 3'd7;

  reg  [              2:0] state_reg;

  // job settings
  reg  [   `CHV_TAG_W-1:0] tag_reg;
  reg  [  `CHV_ITER_W-1:0] trial_iter_reg;
  reg  [ `CHV_DEPTH_W-1:0] depth_reg;
  reg  [     `CHV_K_W-1:0] k_reg;
  reg  [`CHV_BUDGET_W-1:0] budget_reg;
  reg                      search_on_reg;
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
  reg                      pass_reg;
  reg                      abort_pending_reg;
  reg                      release_reg;

  // current phase, plain BP or one trial
  reg                      run_plain_reg;
  reg  [  `CHV_ITER_W-1:0] run_sweep_reg;
  reg  [  `CHV_ITER_W-1:0] run_limit_reg;
  reg                      run_force_reg;
  reg  [       SNAP_W-1:0] run_level_reg;
  reg  [       SNAP_W-1:0] build_level_reg;
  reg                      capture_on_reg;
  reg  [        VAR_W-1:0] cand_reg;
  reg  [      PRIOR_W-1:0] force_prior_reg;

  // result
  reg  [`CHV_STATUS_W-1:0] res_status_reg;
  reg                      res_corr_reg;
  reg  [   `CHV_ERR_W-1:0] res_err_reg;
  reg  [  `CHV_ITER_W-1:0] res_iters_reg;
  reg  [     `CHV_U_W-1:0] res_best_u_reg;

  // job start
  wire                     head_ready;
  wire                     start_decode;
  wire                     start_search;
  wire [   `CHV_ERR_W-1:0] start_err;

  assign head_ready = (jobq_head_err != `CHV_ERR_NONE) | jobq_head_aborted |
      (head_synd_err != `CHV_ERR_NONE) | head_synd_ready;
  assign job_start = (state_reg == ST_IDLE) & jobq_valid & head_ready;
  assign start_err = (jobq_head_err != `CHV_ERR_NONE) ? jobq_head_err : head_synd_err;
  assign start_decode = (start_err == `CHV_ERR_NONE) & ~jobq_head_aborted;
  assign start_search = (jobq_head_depth != {`CHV_DEPTH_W{1'b0}}) &
      (jobq_head_k != {`CHV_K_W{1'b0}}) & (jobq_head_budget != {`CHV_BUDGET_W{1'b0}});

  // initialization and the prior read of a forced candidate
  wire [INIT_W-1:0] init_rows;
  wire              init_read;
  wire              init_last;
  wire              abort_now;

  assign init_rows = code_n[N_W-1:BANK_W] + {{(INIT_W - 1) {1'b0}}, |code_n[BANK_W-1:0]};
  assign init_read = (state_reg == ST_INIT) & ~abort_run;
  assign prior_rd_en = init_read | (state_reg == ST_PRIOR);
  assign prior_rd_row = (state_reg == ST_PRIOR) ? cand_reg[VAR_W-1:BANK_W] :
      init_row_reg[BROW_W-1:0];
  assign init_last = init_read & (init_row_reg == init_rows - 1'b1);
  assign init_wr_en = init_wr_en_reg;
  assign init_wr_row = init_wr_row_reg;
  assign abort_now = abort_pending_reg | abort_run;

  // boundary decisions
  wire                   running;
  wire                   searching;
  wire                   launching;
  wire                   summary;
  wire                   sweep_sum;
  wire                   pass_sum;
  wire                   evaluates;
  wire                   last_sweep;
  wire                   exact_hit;
  wire                   fast_hit;
  wire                   success;
  wire                   decided;
  wire [   `CHV_U_W-1:0] best_u;
  wire                   trial_best;
  wire [   `CHV_U_W-1:0] trial_best_u;
  wire                   decide_go;
  wire                   pass_start;
  wire                   phase_over;
  wire                   plain_over;
  wire                   search_begin;
  wire                   trial_end;
  wire                   launch;
  wire                   job_end;
  wire [`CHV_ITER_W-1:0] end_iters;

  // search controller
  wire                   trial_ready;
  wire                   trial_go;
  wire [      VAR_W-1:0] trial_var;
  wire [     SNAP_W-1:0] search_level;
  wire [   `CHV_U_W-1:0] search_level_u;
  wire                   search_over;
  wire                   saves_done;
  wire                   save_en;

  assign running = (state_reg == ST_RUN);
  assign searching = (state_reg == ST_SEARCH);
  assign launching = (state_reg == ST_PRIOR) | (state_reg == ST_LAUNCH);
  assign summary = running & sum_valid;
  assign sweep_sum = summary & ~pass_reg;
  assign pass_sum = summary & pass_reg;
  assign evaluates = pass_reg | (run_sweep_reg != {`CHV_ITER_W{1'b0}});
  assign last_sweep = (run_sweep_reg + 1'b1 == run_limit_reg);
  assign success = exact_hit | fast_hit;

  assign decide_go = sweep_sum & ~success & ~abort_now & ~last_sweep;
  assign pass_start = sweep_sum & ~success & ~abort_now & last_sweep;
  assign phase_over = pass_sum & ~success & ~abort_now;
  assign plain_over = phase_over & run_plain_reg & ~search_on_reg;
  assign search_begin = phase_over & run_plain_reg & search_on_reg;
  assign trial_end = phase_over & ~run_plain_reg;
  assign launch = trial_go;

  assign job_end = (summary & (success | abort_now)) | plain_over |
      (searching & (abort_now | search_over)) | (launching & abort_now);
  assign end_iters = (sweep_sum & run_plain_reg & ~exact_hit) ? iter_reg + 1'b1 : iter_reg;

  assign copy_last = sweep_sum;

  // snapshots
  wire              snap_read;
  wire              snap_write;
  wire [SLOT_W-1:0] restore_slot;
  wire [SLOT_W-1:0] capture_slot;
  wire              is_restore;

  chv_bt_decide #(
      .SNAPSHOTS(SNAPSHOTS),
      .SNAP_W   (SNAP_W),
      .SLOT_W   (SLOT_W)
  ) u_decide (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_start     (job_start),
      .summary       (summary),
      .pass          (pass_reg),
      .evaluates     (evaluates),
      .phase_plain   (run_plain_reg),
      .capture_on    (capture_on_reg),
      .sum_unsat     (sum_unsat),
      .sum_late      (sum_late),
      .sum_exact     (sum_exact),
      .trial_launch  (launch),
      .launch_u      (search_level_u),
      .exact_hit     (exact_hit),
      .fast_hit      (fast_hit),
      .decided       (decided),
      .best_u        (best_u),
      .trial_best    (trial_best),
      .trial_best_u  (trial_best_u),
      .copy_best_post(copy_best_post),
      .copy_best_last(copy_best_last),
      .build_level   (build_level_reg),
      .restore_level (run_level_reg),
      .restore_slot  (restore_slot),
      .wb_advance    (wb_valid & pipe_adv_back),
      .capture_write (snap_write),
      .capture_slot  (capture_slot),
      .list_valid    (list_valid),
      .save_en       (save_en),
      .saves_done    (saves_done)
  );

  // row pipeline
  wire sweep_start;
  wire drop;

  assign sweep_start = init_last | launch;
  assign drop = job_end | ((state_reg == ST_INIT) & abort_run);

  chv_bt_pipe #(
      .ROW_W        (ROW_W),
      .W_W          (W_W),
      .SLOTS_W      (SLOTS_W),
      .PERF_CYCLES_W(PERF_CYCLES_W),
      .PERF_SLOTS_W (PERF_SLOTS_W)
  ) u_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .code_w        (code_w),
      .sweep_start   (sweep_start),
      .sweep_limit   (run_limit_reg),
      .run_zero_r    (run_plain_reg),
      .run_restore   (~run_plain_reg),
      .run_force     (run_force_reg),
      .pass_start    (pass_start),
      .decide_go     (decide_go),
      .decide_any    (sum_valid),
      .drop          (drop),
      .sweep_decide  (sweep_sum),
      .rd_stall      (rd_stall),
      .pipe_adv_front(pipe_adv_front),
      .pipe_adv_back (pipe_adv_back),
      .is_valid      (is_valid),
      .is_row        (is_row),
      .is_restore    (is_restore),
      .de_valid      (de_valid),
      .de_row        (de_row),
      .rd_valid      (rd_valid),
      .rd_row        (rd_row),
      .rd_zero_r     (rd_zero_r),
      .rd_parity     (rd_parity),
      .rd_restore    (rd_restore),
      .rd_force_en   (rd_force_en),
      .sc_valid      (sc_valid),
      .wb_valid      (wb_valid),
      .wb_row        (wb_row),
      .wb_parity     (wb_parity),
      .pa_valid      (pa_valid),
      .pa_parity     (pa_parity),
      .pa_last_row   (pa_last_row),
      .os_valid      (os_valid),
      .os_parity     (os_parity),
      .os_first_row  (os_first_row),
      .os_last_row   (os_last_row),
      .de_slots      (de_slots),
      .perf_cycles   (perf_cycles),
      .perf_slots    (perf_slots)
  );

  assign snap_read = is_restore & pipe_adv_front;

  chv_bt_snap #(
      .LANES   (LANES),
      .SLOTS   (SNAPSHOTS + 2),
      .W_MAX   (W_MAX),
      .SLOT_W  (SLOT_W),
      .ROW_W   (ROW_W),
      .CS_ROW_W(CS_ROW_W)
  ) u_snap (
      .clk       (clk),
      .read_en   (snap_read),
      .read_slot (restore_slot),
      .read_row  (is_row),
      .load      (pipe_adv_front),
      .snap_cs   (rd_snap_cs),
      .snap_post (rd_snap_post),
      .write_en  (snap_write),
      .write_slot(capture_slot),
      .write_row (wb_row),
      .write_cs  (wb_cs_old),
      .write_post(wb_post_old)
  );

  // level stack and trial controller
  chv_bt_search #(
      .SNAPSHOTS(SNAPSHOTS),
      .SNAP_W   (SNAP_W),
      .VAR_W    (VAR_W)
  ) u_search (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_start   (job_start),
      .depth       (depth_reg),
      .budget      (budget_reg),
      .stop        (abort_now),
      .search_begin(search_begin),
      .begin_u     (best_u),
      .trial_end   (trial_end),
      .trial_best  (trial_best),
      .trial_best_u(trial_best_u),
      .save_en     (save_en),
      .save_level  (build_level_reg),
      .save_count  (list_count),
      .save_var    (list_var),
      .saves_done  (saves_done),
      .trial_ready (trial_ready),
      .launch      (state_reg == ST_LAUNCH),
      .trial_go    (trial_go),
      .trial_var   (trial_var),
      .level       (search_level),
      .level_u     (search_level_u),
      .search_over (search_over),
      .trials      (res_trials),
      .forced_mask (forced_mask),
      .forced_var  (forced_var)
  );

  // job state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      init_row_reg <= {INIT_W{1'b0}};
      init_wr_en_reg <= 1'b0;
      iter_reg <= {`CHV_ITER_W{1'b0}};
      sweeps_reg <= {`CHV_SWEEPS_W{1'b0}};
      pass_reg <= 1'b0;
      abort_pending_reg <= 1'b0;
      release_reg <= 1'b0;
      run_plain_reg <= 1'b1;
      run_sweep_reg <= {`CHV_ITER_W{1'b0}};
      run_force_reg <= 1'b0;
      run_level_reg <= {SNAP_W{1'b0}};
      build_level_reg <= {SNAP_W{1'b0}};
      capture_on_reg <= 1'b0;
      res_status_reg <= `CHV_ST_SUCCESS;
      res_corr_reg <= 1'b0;
      res_err_reg <= `CHV_ERR_NONE;
      res_iters_reg <= {`CHV_ITER_W{1'b0}};
      res_best_u_reg <= {`CHV_U_W{1'b0}};
    end else begin
      init_wr_en_reg <= init_read;
      release_reg <= 1'b0;

      if (abort_run && (running || searching || launching)) begin
        abort_pending_reg <= 1'b1;
      end

      if (sweep_sum) begin
        sweeps_reg <= sweeps_reg + 1'b1;
        run_sweep_reg <= run_sweep_reg + 1'b1;
        if (run_plain_reg) begin
          iter_reg <= iter_reg + 1'b1;
        end
      end

      if (pass_start) begin
        pass_reg <= 1'b1;
      end else if (pass_sum) begin
        pass_reg <= 1'b0;
      end

      case (state_reg)
        ST_IDLE: begin
          if (job_start) begin
            init_row_reg <= {INIT_W{1'b0}};
            iter_reg <= {`CHV_ITER_W{1'b0}};
            sweeps_reg <= {`CHV_SWEEPS_W{1'b0}};
            pass_reg <= 1'b0;
            abort_pending_reg <= 1'b0;
            run_plain_reg <= 1'b1;
            run_sweep_reg <= {`CHV_ITER_W{1'b0}};
            run_force_reg <= 1'b0;
            run_level_reg <= {SNAP_W{1'b0}};
            build_level_reg <= {SNAP_W{1'b0}};
            capture_on_reg <= start_search;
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

        ST_RUN, ST_SEARCH, ST_PRIOR, ST_LAUNCH: begin
          if (job_end) begin
            state_reg <= ST_RESULT;
            release_reg <= 1'b1;
            res_iters_reg <= end_iters;
            if (summary && success) begin
              res_status_reg <= `CHV_ST_SUCCESS;
              res_corr_reg   <= 1'b1;
              res_best_u_reg <= {`CHV_U_W{1'b0}};
            end else if (abort_now) begin
              // no correction before the first decided sweep, the best array still holds the
              // previous job's result
              res_status_reg <= `CHV_ST_ABORTED;
              res_corr_reg   <= decided;
              res_best_u_reg <= decided ? best_u : {`CHV_U_W{1'b0}};
            end else begin
              res_status_reg <= `CHV_ST_INVALID;
              res_corr_reg   <= 1'b1;
              res_best_u_reg <= best_u;
            end
          end else if (search_begin || trial_end) begin
            state_reg <= ST_SEARCH;
          end else if (searching && trial_ready) begin
            state_reg <= ST_PRIOR;
          end else if (state_reg == ST_PRIOR) begin
            state_reg <= ST_LAUNCH;
          end else if (launch) begin
            state_reg <= ST_RUN;
          end
        end

        // the formatter is always free here, because ST_SEND waits for result_done, which
        // follows the last beat of the previous packet
        ST_RESULT: begin
          state_reg <= ST_SEND;
        end

        ST_SEND: begin
          if (result_done) begin
            state_reg <= ST_IDLE;
          end
        end

        default: state_reg <= ST_IDLE;
      endcase

      // trial start, the restore reads the level's slot and nothing is captured until sweep 2
      if (launch) begin
        run_plain_reg   <= 1'b0;
        run_sweep_reg   <= {`CHV_ITER_W{1'b0}};
        run_force_reg   <= 1'b1;
        run_level_reg   <= search_level;
        build_level_reg <= search_level + 1'b1;
        capture_on_reg  <= ({{(`CHV_DEPTH_W - SNAP_W) {1'b0}}, search_level} + 1'b1 < depth_reg);
      end
    end
  end

  // settings of the running job and trial data
  always @(posedge clk) begin
    if (job_start) begin
      tag_reg <= jobq_head_tag;
      trial_iter_reg <= jobq_head_trial_iter;
      depth_reg <= jobq_head_depth;
      k_reg <= jobq_head_k;
      budget_reg <= jobq_head_budget;
      search_on_reg <= start_search;
      norm_reg <= jobq_head_norm;
      window_reg <= jobq_head_window;
      prior_buf_reg <= jobq_head_prior_buf;
      synd_buf_reg <= head_synd_buf;
      run_limit_reg <= jobq_head_max_iter;
    end
    if (searching && trial_ready) begin
      cand_reg <= trial_var;
    end
    if (launch) begin
      run_limit_reg   <= trial_iter_reg;
      force_prior_reg <= prior_lane(prior_rd_data, cand_reg[BANK_W-1:0]);
    end
    init_wr_row_reg <= prior_rd_row;
  end

  function [PRIOR_W-1:0] prior_lane;
    input [LANES*PRIOR_W-1:0] data;
    input [BANK_W-1:0] lane;
    reg [PRIOR_W-1:0] raw;
    begin
      raw = data[lane*PRIOR_W+:PRIOR_W];
      prior_lane = (raw == PRIOR_LOW) ? PRIOR_MIN : raw;
    end
  endfunction

  assign run_active = (state_reg != ST_IDLE);
  assign run_decoding = (state_reg != ST_IDLE) & (state_reg != ST_SEND);
  assign run_tag = tag_reg;
  assign run_prior_buf = prior_buf_reg;
  assign job_norm = norm_reg;
  assign job_window = window_reg;
  assign job_synd_buf = synd_buf_reg;
  assign synd_release = release_reg;

  assign force_var = cand_reg;
  assign force_prior = force_prior_reg;
  assign seed_load = job_start;
  assign seed = jobq_head_seed;
  assign job_k = k_reg;

  // result
  assign res_valid = (state_reg == ST_RESULT);
  assign res_tag = tag_reg;
  assign res_status = res_status_reg;
  assign res_corr = res_corr_reg;
  assign res_err = res_err_reg;
  assign res_iters = res_iters_reg;
  assign res_best_u = res_best_u_reg;
  assign res_sweeps = sweeps_reg;

  // performance
  assign perf_sweep = sweep_sum;

endmodule
