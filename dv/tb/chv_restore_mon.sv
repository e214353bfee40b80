`include "chv_defs.vh"

module chv_restore_mon #(
    parameter N_MAX = `CHV_N_MAX,
    parameter LANES = `CHV_LANES,
    parameter W_MAX = `CHV_W_MAX
) (
    input wire                                                  clk,
    input wire                                                  rst_n,
    input wire                                                  job_start,
    input wire [                                `CHV_TAG_W-1:0] run_tag,
    input wire                                                  pipe_adv_front,
    input wire                                                  pipe_adv_back,
    input wire                                                  rd_valid,
    input wire [                             $clog2(W_MAX)-1:0] rd_row,
    input wire                                                  rd_parity,
    input wire                                                  rd_restore,
    input wire                                                  rd_force_en,
    input wire [LANES+(LANES/4)*(2*`CHV_MAG_W+`CHV_POS_W)-1:0] rd_snap_cs,
    input wire [                        LANES*`CHV_POST_W-1:0] rd_snap_post,
    input wire [                         LANES*`CHV_MSG_W-1:0] rd_r_old,
    input wire [                             $clog2(N_MAX)-1:0] force_var,
    input wire [                              `CHV_PRIOR_W-1:0] force_prior,
    input wire                                                  sc_valid,
    input wire [                           LANES*`CHV_Q_W-1:0] sc_q,
    input wire                                                  wb_valid,
    input wire [                             $clog2(W_MAX)-1:0] wb_row,
    input wire [LANES+(LANES/4)*(2*`CHV_MAG_W+`CHV_POS_W)-1:0] wb_cs_old,
    input wire [                        LANES*`CHV_POST_W-1:0] wb_post_old,
    input wire [                         LANES*`CHV_MSG_W-1:0] wb_r_new,
    input wire                                                  pa_valid,
    input wire [                                    LANES-1:0] pa_hd_new
);
  import chv_tb_pkg::*;

  int unsigned cycle = 0;
  int unsigned de_issue;
  int unsigned rd_issue;
  bit          tag_due = 0;

  // the RD row's pass and row, carried along as SC and WB advance
  bit          sc_known = 0;
  int          sc_pass;
  int          sc_row;
  bit          wb_known = 0;
  int          wb_pass;
  int          wb_row_seen;
  bit          pa_known = 0;
  int          pa_pass;
  int          pa_row;

  initial chv_restore_check::attached = 1;

  always @(posedge clk) begin
    int pass_index;
    cycle <= cycle + 1;
    if (!rst_n) begin
      chv_restore_check::reset();
      tag_due  <= 0;
      sc_known <= 0;
      wb_known <= 0;
      pa_known <= 0;
    end else begin
      if (tag_due) chv_restore_check::job_tag(run_tag);
      tag_due <= job_start;
      if (job_start) chv_restore_check::job_started();

      // samples of this cycle, oldest stage first
      if (pa_valid && pa_known) chv_restore_check::row_decided(pa_pass, pa_row, pa_hd_new);
      if (wb_valid && pipe_adv_back && wb_known) begin
        if (wb_row != wb_row_seen)
          chv_log::error($sformatf("restore monitor: WB row %0d, expected row %0d", wb_row, wb_row_seen));
        chv_restore_check::row_written(wb_pass, wb_row, wb_cs_old, wb_post_old, wb_r_new);
      end
      if (sc_valid && pipe_adv_back && sc_known) chv_restore_check::row_scanned(sc_pass, sc_row, sc_q);
      pass_index = -1;
      if (rd_valid && pipe_adv_front)
        pass_index = chv_restore_check::row_read(
            rd_row, rd_parity, rd_restore, rd_force_en, rd_issue, rd_r_old, rd_snap_cs, rd_snap_post, force_var,
            force_prior
        );

      pa_known <= wb_valid && pipe_adv_back && wb_known;
      pa_pass  <= wb_pass;
      pa_row   <= wb_row_seen;
      if (pipe_adv_back) begin
        wb_known    <= sc_known;
        wb_pass     <= sc_pass;
        wb_row_seen <= sc_row;
        sc_known    <= rd_valid && pipe_adv_front;
        sc_pass     <= pass_index;
        sc_row      <= rd_row;
      end
      if (pipe_adv_front) begin
        rd_issue <= de_issue;
        de_issue <= cycle;
      end
    end
  end

endmodule

bind chv_top chv_restore_mon #(
    .N_MAX(N_MAX),
    .LANES(LANES),
    .W_MAX(W_MAX)
) u_restore_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_start     (job_start),
    .run_tag       (run_tag),
    .pipe_adv_front(pipe_adv_front),
    .pipe_adv_back (pipe_adv_back),
    .rd_valid      (rd_valid),
    .rd_row        (rd_row),
    .rd_parity     (rd_parity),
    .rd_restore    (rd_restore),
    .rd_force_en   (rd_force_en),
    .rd_snap_cs    (rd_snap_cs),
    .rd_snap_post  (rd_snap_post),
    .rd_r_old      (rd_r_old),
    .force_var     (force_var),
    .force_prior   (force_prior),
    .sc_valid      (sc_valid),
    .sc_q          (sc_q),
    .wb_valid      (wb_valid),
    .wb_row        (wb_row),
    .wb_cs_old     (wb_cs_old),
    .wb_post_old   (wb_post_old),
    .wb_r_new      (wb_r_new),
    .pa_valid      (pa_valid),
    .pa_hd_new     (pa_hd_new)
);
