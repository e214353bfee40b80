`include "chv_defs.vh"

module chv_top #(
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

    // table and prior port
    input  wire [  `CHV_AXI_ID_W-1:0] s_axi_awid,
    input  wire [`CHV_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                7:0] s_axi_awlen,
    input  wire [                2:0] s_axi_awsize,
    input  wire [                1:0] s_axi_awburst,
    input  wire                       s_axi_awvalid,
    output wire                       s_axi_awready,
    input  wire [               63:0] s_axi_wdata,
    input  wire [                7:0] s_axi_wstrb,
    input  wire                       s_axi_wlast,
    input  wire                       s_axi_wvalid,
    output wire                       s_axi_wready,
    output wire [  `CHV_AXI_ID_W-1:0] s_axi_bid,
    output wire [                1:0] s_axi_bresp,
    output wire                       s_axi_bvalid,
    input  wire                       s_axi_bready,
    input  wire [  `CHV_AXI_ID_W-1:0] s_axi_arid,
    input  wire [`CHV_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                7:0] s_axi_arlen,
    input  wire [                2:0] s_axi_arsize,
    input  wire [                1:0] s_axi_arburst,
    input  wire                       s_axi_arvalid,
    output wire                       s_axi_arready,
    output wire [  `CHV_AXI_ID_W-1:0] s_axi_rid,
    output wire [               63:0] s_axi_rdata,
    output wire [                1:0] s_axi_rresp,
    output wire                       s_axi_rlast,
    output wire                       s_axi_rvalid,
    input  wire                       s_axi_rready,

    // syndrome stream
    input  wire [                63:0] s_axis_tdata,
    input  wire [`CHV_AXIS_USER_W-1:0] s_axis_tuser,
    input  wire                        s_axis_tlast,
    input  wire                        s_axis_tvalid,
    output wire                        s_axis_tready,

    // result stream
    output wire [          63:0] m_axis_tdata,
    output wire [`CHV_TAG_W-1:0] m_axis_tuser,
    output wire                  m_axis_tlast,
    output wire                  m_axis_tvalid,
    input  wire                  m_axis_tready,

    output wire irq
);

  `include "chv_params.vh"

  localparam SLOTS_W = $clog2(LANES + 1);
  localparam PERF_CYCLES_W = $clog2(2 * W_MAX + 2);
  localparam PERF_SLOTS_W = $clog2(LANES * W_MAX + 1);

  // code commit and committed dimensions
  wire                          commit_req;
  wire [                  12:0] commit_n;
  wire [                  11:0] commit_m;
  wire [                   9:0] commit_w;
  wire                          commit_done;
  wire [                   1:0] code_state;
  wire [        `CHV_ERR_W-1:0] code_err;
  wire [                   9:0] code_err_row;
  wire [                   7:0] code_err_index;
  wire [               N_W-1:0] code_n;
  wire [               M_W-1:0] code_m;
  wire [               W_W-1:0] code_w;
  wire                          jobs_active;
  wire [                   1:0] prior_busy;

  // job queue
  wire                          jobq_valid;
  wire [        `CHV_TAG_W-1:0] jobq_head_tag;
  wire [       `CHV_ITER_W-1:0] jobq_head_max_iter;
  wire [       `CHV_ITER_W-1:0] jobq_head_trial_iter;
  wire [      `CHV_DEPTH_W-1:0] jobq_head_depth;
  wire [          `CHV_K_W-1:0] jobq_head_k;
  wire [     `CHV_BUDGET_W-1:0] jobq_head_budget;
  wire [                   3:0] jobq_head_window;
  wire [                   1:0] jobq_head_norm;
  wire                          jobq_head_prior_buf;
  wire [       `CHV_LFSR_W-1:0] jobq_head_seed;
  wire [        `CHV_ERR_W-1:0] jobq_head_err;
  wire                          jobq_head_aborted;
  wire [                   1:0] jobq_head_slot;
  wire                          jobq_push;
  wire [                   1:0] jobq_push_slot;
  wire [        `CHV_TAG_W-1:0] jobq_push_tag;
  wire                          jobq_push_wait;
  wire                          abort_queued;
  wire [                   1:0] abort_slot;
  wire                          abort_run;
  wire [    `CHV_TIMEOUT_W-1:0] synd_timeout;
  wire                          stray_pulse;

  // running job
  wire                          job_start;
  wire                          run_active;
  wire                          run_decoding;
  wire [        `CHV_TAG_W-1:0] run_tag;
  wire                          run_prior_buf;
  wire [                   1:0] job_norm;
  wire [                   3:0] job_window;
  wire                          job_synd_buf;
  wire                          head_synd_ready;
  wire [        `CHV_ERR_W-1:0] head_synd_err;
  wire                          head_synd_buf;
  wire                          synd_release;

  // results
  wire                          res_valid;
  wire [        `CHV_TAG_W-1:0] res_tag;
  wire [     `CHV_STATUS_W-1:0] res_status;
  wire                          res_corr;
  wire [        `CHV_ERR_W-1:0] res_err;
  wire [       `CHV_ITER_W-1:0] res_iters;
  wire [     `CHV_BUDGET_W-1:0] res_trials;
  wire [          `CHV_U_W-1:0] res_best_u;
  wire [     `CHV_SWEEPS_W-1:0] res_sweeps;
  wire                          result_busy;
  wire                          result_done;
  wire [        `CHV_TAG_W-1:0] result_tag;
  wire [     `CHV_STATUS_W-1:0] result_status;
  wire [        `CHV_ERR_W-1:0] result_err;
  wire [       CORR_WORD_W-1:0] corr_word_addr;
  wire [                  63:0] corr_word;

  // performance
  wire                          perf_sweep;
  wire [     PERF_CYCLES_W-1:0] perf_cycles;
  wire [      PERF_SLOTS_W-1:0] perf_slots;

  // sweep pipeline control
  wire                          pipe_adv_front;
  wire                          pipe_adv_back;
  wire                          rd_stall;
  wire                          is_valid;
  wire [             ROW_W-1:0] is_row;
  wire                          de_valid;
  wire [             ROW_W-1:0] de_row;
  wire                          rd_valid;
  wire [             ROW_W-1:0] rd_row;
  wire                          rd_zero_r;
  wire                          rd_parity;
  wire                          sc_valid;
  wire                          wb_valid;
  wire [             ROW_W-1:0] wb_row;
  wire                          wb_parity;
  wire                          pa_valid;
  wire                          pa_parity;
  wire                          pa_last_row;
  wire                          os_valid;

  // decoded row
  wire [       LANES*VAR_W-1:0] de_lane_var;
  wire [             LANES-1:0] de_lane_valid;
  wire [             LANES-1:0] de_lane_first;
  wire [             LANES-1:0] de_lane_last;
  wire [      LANES*DESC_W-1:0] de_lane_desc;
  wire [  LANES*`CHV_POS_W-1:0] de_lane_pos;
  wire [               CPW-1:0] de_desc_valid;
  wire [         CPW*CHK_W-1:0] de_desc_check;
  wire [           SLOTS_W-1:0] de_slots;

  // messages between the variable and check units
  wire [  LANES*`CHV_MSG_W-1:0] rd_r_old;
  wire [    LANES*`CHV_Q_W-1:0] sc_q;
  wire [  LANES*`CHV_MSG_W-1:0] wb_r_new;
  wire [               CPW-1:0] rd_desc_synd;

  // parities and sweep summary
  wire [             LANES-1:0] pa_hd_new;
  wire [             LANES-1:0] pa_prev_hd;
  wire [             LANES-1:0] pa_late;
  wire [               CPW-1:0] os_check_unsat;
  wire                          sum_valid;
  wire [          `CHV_U_W-1:0] sum_unsat;
  wire [          `CHV_U_W-1:0] sum_late;
  wire [          `CHV_U_W-1:0] sum_exact;

  // initialization and hard decision copies
  wire                          prior_rd_en;
  wire [            BROW_W-1:0] prior_rd_row;
  wire [LANES*`CHV_PRIOR_W-1:0] prior_rd_data;
  wire                          init_wr_en;
  wire [            BROW_W-1:0] init_wr_row;
  wire                          copy_last;
  wire                          copy_best_post;
  wire                          copy_best_last;

  // oscillation offers
  wire [             LANES-1:0] os_offer;
  wire [       LANES*VAR_W-1:0] os_offer_var;
  wire [LANES*`CHV_COUNT_W-1:0] os_offer_count;

  // snapshots, forcing and candidates
  wire                          rd_restore;
  wire [          CS_ROW_W-1:0] rd_snap_cs;
  wire [ LANES*`CHV_POST_W-1:0] rd_snap_post;
  wire [          CS_ROW_W-1:0] wb_cs_old;
  wire [ LANES*`CHV_POST_W-1:0] wb_post_old;
  wire                          rd_force_en;
  wire [             VAR_W-1:0] force_var;
  wire [      `CHV_PRIOR_W-1:0] force_prior;
  wire                          os_parity;
  wire                          os_first_row;
  wire                          os_last_row;
  wire                          seed_load;
  wire [       `CHV_LFSR_W-1:0] seed;
  wire [          `CHV_K_W-1:0] job_k;
  wire [         SNAPSHOTS-1:0] forced_mask;
  wire [   SNAPSHOTS*VAR_W-1:0] forced_var;
  wire                          list_valid;
  wire [          `CHV_K_W-1:0] list_count;
  wire [  `CHV_K_MAX*VAR_W-1:0] list_var;

  chv_regs_q #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_regs_q (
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

  chv_code #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_code (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axi_awid    (s_axi_awid),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awlen   (s_axi_awlen),
      .s_axi_awsize  (s_axi_awsize),
      .s_axi_awburst (s_axi_awburst),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wlast   (s_axi_wlast),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bid     (s_axi_bid),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_arid    (s_axi_arid),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arlen   (s_axi_arlen),
      .s_axi_arsize  (s_axi_arsize),
      .s_axi_arburst (s_axi_arburst),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rid     (s_axi_rid),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rlast   (s_axi_rlast),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .commit_req    (commit_req),
      .commit_n      (commit_n),
      .commit_m      (commit_m),
      .commit_w      (commit_w),
      .commit_done   (commit_done),
      .code_state    (code_state),
      .code_err      (code_err),
      .code_err_row  (code_err_row),
      .code_err_index(code_err_index),
      .code_n        (code_n),
      .code_m        (code_m),
      .code_w        (code_w),
      .jobs_active   (jobs_active),
      .prior_busy    (prior_busy),
      .pipe_adv_front(pipe_adv_front),
      .is_valid      (is_valid),
      .is_row        (is_row),
      .de_lane_var   (de_lane_var),
      .de_lane_valid (de_lane_valid),
      .de_lane_first (de_lane_first),
      .de_lane_last  (de_lane_last),
      .de_lane_desc  (de_lane_desc),
      .de_lane_pos   (de_lane_pos),
      .de_desc_valid (de_desc_valid),
      .de_desc_check (de_desc_check),
      .de_slots      (de_slots),
      .prior_rd_en   (prior_rd_en),
      .prior_rd_buf  (run_prior_buf),
      .prior_rd_row  (prior_rd_row),
      .prior_rd_data (prior_rd_data)
  );

  chv_cnu #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_cnu (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_norm      (job_norm),
      .pipe_adv_front(pipe_adv_front),
      .pipe_adv_back (pipe_adv_back),
      .is_valid      (is_valid),
      .is_row        (is_row),
      .de_valid      (de_valid),
      .de_row        (de_row),
      .de_lane_valid (de_lane_valid),
      .de_lane_desc  (de_lane_desc),
      .de_lane_pos   (de_lane_pos),
      .de_desc_valid (de_desc_valid),
      .rd_valid      (rd_valid),
      .rd_row        (rd_row),
      .rd_zero_r     (rd_zero_r),
      .rd_restore    (rd_restore),
      .rd_snap_cs    (rd_snap_cs),
      .rd_desc_synd  (rd_desc_synd),
      .rd_r_old      (rd_r_old),
      .sc_valid      (sc_valid),
      .sc_q          (sc_q),
      .wb_valid      (wb_valid),
      .wb_row        (wb_row),
      .wb_parity     (wb_parity),
      .wb_r_new      (wb_r_new),
      .wb_cs_old     (wb_cs_old)
  );

  chv_vnu #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_vnu (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_window    (job_window),
      .pipe_adv_front(pipe_adv_front),
      .pipe_adv_back (pipe_adv_back),
      .rd_stall      (rd_stall),
      .de_valid      (de_valid),
      .de_lane_var   (de_lane_var),
      .de_lane_valid (de_lane_valid),
      .de_lane_first (de_lane_first),
      .de_lane_last  (de_lane_last),
      .de_lane_desc  (de_lane_desc),
      .rd_valid      (rd_valid),
      .rd_parity     (rd_parity),
      .rd_r_old      (rd_r_old),
      .rd_restore    (rd_restore),
      .rd_snap_post  (rd_snap_post),
      .rd_force_en   (rd_force_en),
      .force_var     (force_var),
      .force_prior   (force_prior),
      .sc_valid      (sc_valid),
      .sc_q          (sc_q),
      .wb_valid      (wb_valid),
      .wb_parity     (wb_parity),
      .wb_r_new      (wb_r_new),
      .wb_post_old   (wb_post_old),
      .pa_valid      (pa_valid),
      .pa_hd_new     (pa_hd_new),
      .pa_prev_hd    (pa_prev_hd),
      .pa_late       (pa_late),
      .os_valid      (os_valid),
      .os_check_unsat(os_check_unsat),
      .os_offer      (os_offer),
      .os_offer_var  (os_offer_var),
      .os_offer_count(os_offer_count),
      .prior_rd_data (prior_rd_data),
      .init_wr_en    (init_wr_en),
      .init_wr_row   (init_wr_row),
      .copy_last     (copy_last),
      .copy_best_post(copy_best_post),
      .copy_best_last(copy_best_last),
      .corr_word_addr(corr_word_addr),
      .corr_word     (corr_word)
  );

  chv_synd #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_synd (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .code_n         (code_n),
      .code_m         (code_m),
      .jobq_push      (jobq_push),
      .jobq_push_slot (jobq_push_slot),
      .jobq_push_tag  (jobq_push_tag),
      .jobq_push_wait (jobq_push_wait),
      .jobq_head_slot (jobq_head_slot),
      .abort_queued   (abort_queued),
      .abort_slot     (abort_slot),
      .synd_timeout   (synd_timeout),
      .stray_pulse    (stray_pulse),
      .job_start      (job_start),
      .head_synd_ready(head_synd_ready),
      .head_synd_err  (head_synd_err),
      .head_synd_buf  (head_synd_buf),
      .job_synd_buf   (job_synd_buf),
      .synd_release   (synd_release),
      .pipe_adv_front (pipe_adv_front),
      .pipe_adv_back  (pipe_adv_back),
      .de_valid       (de_valid),
      .de_lane_valid  (de_lane_valid),
      .de_lane_desc   (de_lane_desc),
      .de_desc_valid  (de_desc_valid),
      .de_desc_check  (de_desc_check),
      .rd_desc_synd   (rd_desc_synd),
      .pa_valid       (pa_valid),
      .pa_parity      (pa_parity),
      .pa_last_row    (pa_last_row),
      .pa_hd_new      (pa_hd_new),
      .pa_prev_hd     (pa_prev_hd),
      .pa_late        (pa_late),
      .os_check_unsat (os_check_unsat),
      .sum_valid      (sum_valid),
      .sum_unsat      (sum_unsat),
      .sum_late       (sum_late),
      .sum_exact      (sum_exact),
      .res_valid      (res_valid),
      .res_tag        (res_tag),
      .res_status     (res_status),
      .res_corr       (res_corr),
      .res_err        (res_err),
      .res_iters      (res_iters),
      .res_trials     (res_trials),
      .res_best_u     (res_best_u),
      .res_sweeps     (res_sweeps),
      .corr_word_addr (corr_word_addr),
      .corr_word      (corr_word),
      .result_busy    (result_busy),
      .result_done    (result_done),
      .result_tag     (result_tag),
      .result_status  (result_status),
      .result_err     (result_err)
  );

  chv_bt #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_bt (
      .clk                 (clk),
      .rst_n               (rst_n),
      .code_n              (code_n),
      .code_w              (code_w),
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
      .head_synd_ready     (head_synd_ready),
      .head_synd_err       (head_synd_err),
      .head_synd_buf       (head_synd_buf),
      .job_start           (job_start),
      .abort_run           (abort_run),
      .run_active          (run_active),
      .run_decoding        (run_decoding),
      .run_tag             (run_tag),
      .run_prior_buf       (run_prior_buf),
      .job_norm            (job_norm),
      .job_window          (job_window),
      .job_synd_buf        (job_synd_buf),
      .synd_release        (synd_release),
      .pipe_adv_front      (pipe_adv_front),
      .pipe_adv_back       (pipe_adv_back),
      .rd_stall            (rd_stall),
      .is_valid            (is_valid),
      .is_row              (is_row),
      .de_valid            (de_valid),
      .de_row              (de_row),
      .de_slots            (de_slots),
      .rd_valid            (rd_valid),
      .rd_row              (rd_row),
      .rd_zero_r           (rd_zero_r),
      .rd_parity           (rd_parity),
      .rd_restore          (rd_restore),
      .rd_force_en         (rd_force_en),
      .sc_valid            (sc_valid),
      .wb_valid            (wb_valid),
      .wb_row              (wb_row),
      .wb_parity           (wb_parity),
      .pa_valid            (pa_valid),
      .pa_parity           (pa_parity),
      .pa_last_row         (pa_last_row),
      .os_valid            (os_valid),
      .os_parity           (os_parity),
      .os_first_row        (os_first_row),
      .os_last_row         (os_last_row),
      .rd_snap_cs          (rd_snap_cs),
      .rd_snap_post        (rd_snap_post),
      .wb_cs_old           (wb_cs_old),
      .wb_post_old         (wb_post_old),
      .force_var           (force_var),
      .force_prior         (force_prior),
      .prior_rd_data       (prior_rd_data),
      .seed_load           (seed_load),
      .seed                (seed),
      .job_k               (job_k),
      .forced_mask         (forced_mask),
      .forced_var          (forced_var),
      .list_valid          (list_valid),
      .list_count          (list_count),
      .list_var            (list_var),
      .sum_valid           (sum_valid),
      .sum_unsat           (sum_unsat),
      .sum_late            (sum_late),
      .sum_exact           (sum_exact),
      .prior_rd_en         (prior_rd_en),
      .prior_rd_row        (prior_rd_row),
      .init_wr_en          (init_wr_en),
      .init_wr_row         (init_wr_row),
      .copy_last           (copy_last),
      .copy_best_post      (copy_best_post),
      .copy_best_last      (copy_best_last),
      .res_valid           (res_valid),
      .res_tag             (res_tag),
      .res_status          (res_status),
      .res_corr            (res_corr),
      .res_err             (res_err),
      .res_iters           (res_iters),
      .res_trials          (res_trials),
      .res_best_u          (res_best_u),
      .res_sweeps          (res_sweeps),
      .result_done         (result_done),
      .perf_sweep          (perf_sweep),
      .perf_cycles         (perf_cycles),
      .perf_slots          (perf_slots)
  );

  chv_osc #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_osc (
      .clk           (clk),
      .rst_n         (rst_n),
      .seed_load     (seed_load),
      .seed          (seed),
      .job_k         (job_k),
      .forced_mask   (forced_mask),
      .forced_var    (forced_var),
      .os_valid      (os_valid),
      .os_parity     (os_parity),
      .os_first_row  (os_first_row),
      .os_last_row   (os_last_row),
      .os_offer      (os_offer),
      .os_offer_var  (os_offer_var),
      .os_offer_count(os_offer_count),
      .list_valid    (list_valid),
      .list_count    (list_count),
      .list_var      (list_var)
  );

endmodule
