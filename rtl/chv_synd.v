`include "chv_defs.vh"

module chv_synd #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    clk,
    rst_n,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    s_axis_tvalid,
    s_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    code_n,
    code_m,
    jobq_push,
    jobq_push_slot,
    jobq_push_tag,
    jobq_push_wait,
    jobq_head_slot,
    abort_queued,
    abort_slot,
    synd_timeout,
    stray_pulse,
    job_start,
    head_synd_ready,
    head_synd_err,
    head_synd_buf,
    job_synd_buf,
    synd_release,
    pipe_adv_front,
    pipe_adv_back,
    de_valid,
    de_lane_valid,
    de_lane_desc,
    de_desc_valid,
    de_desc_check,
    rd_desc_synd,
    pa_valid,
    pa_parity,
    pa_last_row,
    pa_hd_new,
    pa_prev_hd,
    pa_late,
    os_check_unsat,
    sum_valid,
    sum_unsat,
    sum_late,
    sum_exact,
    res_valid,
    res_tag,
    res_status,
    res_corr,
    res_err,
    res_iters,
    res_trials,
    res_best_u,
    res_sweeps,
    corr_word_addr,
    corr_word,
    result_busy,
    result_done,
    result_tag,
    result_status,
    result_err
);

  `include "chv_params.vh"

  input wire clk;
  input wire rst_n;

  input wire [63:0] s_axis_tdata;
  input wire [`CHV_AXIS_USER_W-1:0] s_axis_tuser;
  input wire s_axis_tlast;
  input wire s_axis_tvalid;
  output wire s_axis_tready;

  output wire [63:0] m_axis_tdata;
  output wire [`CHV_TAG_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;
  output wire m_axis_tvalid;
  input wire m_axis_tready;

  input wire [N_W-1:0] code_n;
  input wire [M_W-1:0] code_m;

  input wire jobq_push;
  input wire [1:0] jobq_push_slot;
  input wire [`CHV_TAG_W-1:0] jobq_push_tag;
  input wire jobq_push_wait;
  input wire [1:0] jobq_head_slot;
  input wire abort_queued;
  input wire [1:0] abort_slot;
  input wire [`CHV_TIMEOUT_W-1:0] synd_timeout;
  output wire stray_pulse;

  input wire job_start;
  output wire head_synd_ready;
  output wire [`CHV_ERR_W-1:0] head_synd_err;
  output wire head_synd_buf;
  input wire job_synd_buf;
  input wire synd_release;

  input wire pipe_adv_front;
  input wire pipe_adv_back;

  input wire de_valid;
  input wire [LANES-1:0] de_lane_valid;
  input wire [LANES*DESC_W-1:0] de_lane_desc;
  input wire [CPW-1:0] de_desc_valid;
  input wire [CPW*CHK_W-1:0] de_desc_check;
  output wire [CPW-1:0] rd_desc_synd;

  input wire pa_valid;
  input wire pa_parity;
  input wire pa_last_row;
  input wire [LANES-1:0] pa_hd_new;
  input wire [LANES-1:0] pa_prev_hd;
  input wire [LANES-1:0] pa_late;
  output wire [CPW-1:0] os_check_unsat;
  output wire sum_valid;
  output wire [`CHV_U_W-1:0] sum_unsat;
  output wire [`CHV_U_W-1:0] sum_late;
  output wire [`CHV_U_W-1:0] sum_exact;

  input wire res_valid;
  input wire [`CHV_TAG_W-1:0] res_tag;
  input wire [`CHV_STATUS_W-1:0] res_status;
  input wire res_corr;
  input wire [`CHV_ERR_W-1:0] res_err;
  input wire [`CHV_ITER_W-1:0] res_iters;
  input wire [`CHV_BUDGET_W-1:0] res_trials;
  input wire [`CHV_U_W-1:0] res_best_u;
  input wire [`CHV_SWEEPS_W-1:0] res_sweeps;
  output wire [CORR_WORD_W-1:0] corr_word_addr;
  input wire [63:0] corr_word;
  output wire result_busy;
  output wire result_done;
  output wire [`CHV_TAG_W-1:0] result_tag;
  output wire [`CHV_STATUS_W-1:0] result_status;
  output wire [`CHV_ERR_W-1:0] result_err;

  wire [M_MAX-1:0] synd_buf0;
  wire [M_MAX-1:0] synd_buf1;

  chv_synd_intake #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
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
      .synd_release   (synd_release),
      .synd_buf0      (synd_buf0),
      .synd_buf1      (synd_buf1)
  );

  chv_synd_parity #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_parity (
      .clk           (clk),
      .rst_n         (rst_n),
      .synd_buf0     (synd_buf0),
      .synd_buf1     (synd_buf1),
      .job_synd_buf  (job_synd_buf),
      .job_start     (job_start),
      .pipe_adv_front(pipe_adv_front),
      .pipe_adv_back (pipe_adv_back),
      .de_valid      (de_valid),
      .de_lane_valid (de_lane_valid),
      .de_lane_desc  (de_lane_desc),
      .de_desc_valid (de_desc_valid),
      .de_desc_check (de_desc_check),
      .rd_desc_synd  (rd_desc_synd),
      .pa_valid      (pa_valid),
      .pa_parity     (pa_parity),
      .pa_last_row   (pa_last_row),
      .pa_hd_new     (pa_hd_new),
      .pa_prev_hd    (pa_prev_hd),
      .pa_late       (pa_late),
      .os_check_unsat(os_check_unsat),
      .sum_valid     (sum_valid),
      .sum_unsat     (sum_unsat),
      .sum_late      (sum_late),
      .sum_exact     (sum_exact)
  );

  chv_synd_format #(
      .N_MAX    (N_MAX),
      .M_MAX    (M_MAX),
      .E_MAX    (E_MAX),
      .LANES    (LANES),
      .SNAPSHOTS(SNAPSHOTS),
      .W_MAX    (W_MAX)
  ) u_format (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .code_n        (code_n),
      .res_valid     (res_valid),
      .res_tag       (res_tag),
      .res_status    (res_status),
      .res_corr      (res_corr),
      .res_err       (res_err),
      .res_iters     (res_iters),
      .res_trials    (res_trials),
      .res_best_u    (res_best_u),
      .res_sweeps    (res_sweeps),
      .corr_word_addr(corr_word_addr),
      .corr_word     (corr_word),
      .result_busy   (result_busy),
      .result_done   (result_done),
      .result_tag    (result_tag),
      .result_status (result_status),
      .result_err    (result_err)
  );

endmodule
