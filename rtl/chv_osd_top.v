`include "chv_osd_defs.vh"

module chv_osd_top (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire [`CHV_OSD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [                    31:0] s_axil_wdata,
    input  wire [                     3:0] s_axil_wstrb,
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    output wire [                     1:0] s_axil_bresp,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    input  wire [`CHV_OSD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    output wire [                    31:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,

    // table port
    input  wire [  `CHV_OSD_AXI_ID_W-1:0] s_axi_awid,
    input  wire [`CHV_OSD_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                    7:0] s_axi_awlen,
    input  wire [                    2:0] s_axi_awsize,
    input  wire [                    1:0] s_axi_awburst,
    input  wire                           s_axi_awvalid,
    output wire                           s_axi_awready,
    input  wire [                   63:0] s_axi_wdata,
    input  wire [                    7:0] s_axi_wstrb,
    input  wire                           s_axi_wlast,
    input  wire                           s_axi_wvalid,
    output wire                           s_axi_wready,
    output wire [  `CHV_OSD_AXI_ID_W-1:0] s_axi_bid,
    output wire [                    1:0] s_axi_bresp,
    output wire                           s_axi_bvalid,
    input  wire                           s_axi_bready,
    input  wire [  `CHV_OSD_AXI_ID_W-1:0] s_axi_arid,
    input  wire [`CHV_OSD_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                    7:0] s_axi_arlen,
    input  wire [                    2:0] s_axi_arsize,
    input  wire [                    1:0] s_axi_arburst,
    input  wire                           s_axi_arvalid,
    output wire                           s_axi_arready,
    output wire [  `CHV_OSD_AXI_ID_W-1:0] s_axi_rid,
    output wire [                   63:0] s_axi_rdata,
    output wire [                    1:0] s_axi_rresp,
    output wire                           s_axi_rlast,
    output wire                           s_axi_rvalid,
    input  wire                           s_axi_rready,

    // jobs
    input  wire [              63:0] s_axis_tdata,
    input  wire [`CHV_OSD_TAG_W-1:0] s_axis_tuser,
    input  wire                      s_axis_tlast,
    input  wire                      s_axis_tvalid,
    output wire                      s_axis_tready,

    // results
    output wire [              63:0] m_axis_tdata,
    output wire [`CHV_OSD_TAG_W-1:0] m_axis_tuser,
    output wire                      m_axis_tlast,
    output wire                      m_axis_tvalid,
    input  wire                      m_axis_tready,

    output wire irq
);

  localparam FIELD_W = `CHV_OSD_FIELD_W;
  localparam LANES = `CHV_OSD_FIELDS_PER_WORD;

  // registers and table
  wire [FIELD_W-1:0] table_n;
  wire [FIELD_W-1:0] table_m;
  wire [FIELD_W-1:0] table_e;
  wire commit_req;
  wire [1:0] table_state;
  wire [`CHV_OSD_ERR_W-1:0] table_error;
  wire [FIELD_W-1:0] table_err_loc;
  wire table_refused;
  wire commit_done;
  wire commit_refused;
  wire [`CHV_OSD_N_W-1:0] code_n;
  wire [`CHV_OSD_M_W-1:0] code_m;
  wire [`CHV_OSD_THRESH_W-1:0] set_threshold;
  wire [`CHV_OSD_LIMIT_W-1:0] set_col_limit;
  wire [`CHV_OSD_LAMBDA_W-1:0] set_lambda;
  wire abort_req;

  // head job
  wire job_ready;
  wire job_buffer;
  wire [`CHV_OSD_TAG_W-1:0] job_tag;
  wire job_rejected;
  wire [`CHV_OSD_ERR_W-1:0] job_error;
  wire [`CHV_OSD_THRESH_W-1:0] job_threshold;
  wire [`CHV_OSD_LIMIT_W-1:0] job_col_limit;
  wire [`CHV_OSD_LAMBDA_W-1:0] job_lambda;
  wire [`CHV_OSD_M_MAX-1:0] job_synd;
  wire [`CHV_OSD_BINS*`CHV_OSD_HIST_W-1:0] job_hist;
  wire sel_hard_rd_en;
  wire [`CHV_OSD_HARD_WORD_W-1:0] sel_hard_rd_word;
  wire out_hard_rd_en;
  wire [`CHV_OSD_HARD_WORD_W-1:0] out_hard_rd_word;
  wire [63:0] hard_rd_data;
  wire soft_rd_en;
  wire [`CHV_OSD_SOFT_WORD_W-1:0] soft_rd_word;
  wire [63:0] soft_rd_data;
  wire block_busy;
  wire [1:0] buffers_used;
  wire first_beat;
  wire drained;

  // job flow
  wire job_take;
  wire reject_start;
  wire build_start;
  wire elim_done;
  wire [1:0] elim_outcome;
  wire cs_done;
  wire header_load;
  wire result_done;
  wire core_abort;
  wire core_busy;
  wire status_core_busy;
  wire result_busy;
  wire [`CHV_OSD_STATUS_W-1:0] result_status;
  wire clear_done;

  // column reads
  wire sel_ptr_rd_en;
  wire [`CHV_OSD_VAR_W-1:0] sel_ptr_rd_col;
  wire sel_chk_rd_en;
  wire [`CHV_OSD_CHK_WORD_W-1:0] sel_chk_rd_word;
  wire elim_ptr_rd_en;
  wire [`CHV_OSD_VAR_W-1:0] elim_ptr_rd_col;
  wire elim_chk_rd_en;
  wire [`CHV_OSD_CHK_WORD_W-1:0] elim_chk_rd_word;
  wire out_ptr_rd_en;
  wire [`CHV_OSD_VAR_W-1:0] out_ptr_rd_col;
  wire out_chk_rd_en;
  wire [`CHV_OSD_CHK_WORD_W-1:0] out_chk_rd_word;
  wire [FIELD_W-1:0] ptr_rd_start;
  wire [FIELD_W-1:0] ptr_rd_end;
  wire [63:0] chk_rd_data;

  // list and residual
  wire [`CHV_OSD_COL_W-1:0] list_a_index;
  wire [`CHV_OSD_VAR_W-1:0] list_a_var;
  wire [`CHV_OSD_REL_W-1:0] list_a_rel;
  wire [`CHV_OSD_COL_W-1:0] list_b_index;
  wire [`CHV_OSD_REL_W-1:0] list_b_rel;
  wire [`CHV_OSD_COL_W-1:0] list_c_index;
  wire [`CHV_OSD_VAR_W-1:0] list_c_var;
  wire [`CHV_OSD_C_W-1:0] list_count;
  wire [`CHV_OSD_HIST_W-1:0] eligible_count;
  wire [`CHV_OSD_M_MAX-1:0] residual;
  wire [LANES-1:0] res_toggle_valid;
  wire [LANES*`CHV_OSD_CHK_W-1:0] res_toggle_check;
  wire residual_zero;

  // elimination array
  wire [`CHV_OSD_C_W-1:0] cols_used;
  wire [`CHV_OSD_R_W-1:0] rows_used;
  wire [`CHV_OSD_C_W-1:0] rank;
  wire [`CHV_OSD_R_MAX-1:0] col_bits;
  wire col_pivot;
  wire [`CHV_OSD_R_MAX-1:0] aug_bits;
  wire [`CHV_OSD_R_MAX-1:0] row_pivot;
  wire [`CHV_OSD_R_MAX*`CHV_OSD_REL_W-1:0] row_rel;
  wire cs_rotate;
  wire final_rotate;

  // best candidate
  wire [`CHV_OSD_CAND_W-1:0] best_candidate;
  wire [`CHV_OSD_COST_W-1:0] best_cost;
  wire [`CHV_OSD_CAND_W-1:0] cand_count;
  wire [`CHV_OSD_LAMBDA_W-1:0] order_used;
  wire [`CHV_OSD_R_MAX-1:0] best_rows;
  wire [1:0] best_flip_valid;
  wire [2*`CHV_OSD_COL_W-1:0] best_flip_index;

  // no unit reads the head buffer number
  wire unused_job_buffer;

  assign unused_job_buffer = job_buffer;

  // The select state leaves idle only after the take, so the take cycle is added
  // to keep STATUS busy from the take itself.
  assign status_core_busy = core_busy | job_take;

  chv_osd_regs u_regs (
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
      .table_n       (table_n),
      .table_m       (table_m),
      .table_e       (table_e),
      .commit_req    (commit_req),
      .table_state   (table_state),
      .table_error   (table_error),
      .table_err_loc (table_err_loc),
      .table_refused (table_refused),
      .commit_done   (commit_done),
      .commit_refused(commit_refused),
      .set_threshold (set_threshold),
      .set_col_limit (set_col_limit),
      .set_lambda    (set_lambda),
      .abort_req     (abort_req),
      .abort_taken   (core_abort),
      .core_busy     (status_core_busy),
      .result_busy   (result_busy),
      .buffers_used  (buffers_used),
      .clear_done    (clear_done),
      .first_beat    (first_beat),
      .drained       (drained),
      .result_done   (result_done),
      .result_status (result_status),
      .irq           (irq)
  );

  chv_osd_table u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axi_awid      (s_axi_awid),
      .s_axi_awaddr    (s_axi_awaddr),
      .s_axi_awlen     (s_axi_awlen),
      .s_axi_awsize    (s_axi_awsize),
      .s_axi_awburst   (s_axi_awburst),
      .s_axi_awvalid   (s_axi_awvalid),
      .s_axi_awready   (s_axi_awready),
      .s_axi_wdata     (s_axi_wdata),
      .s_axi_wstrb     (s_axi_wstrb),
      .s_axi_wlast     (s_axi_wlast),
      .s_axi_wvalid    (s_axi_wvalid),
      .s_axi_wready    (s_axi_wready),
      .s_axi_bid       (s_axi_bid),
      .s_axi_bresp     (s_axi_bresp),
      .s_axi_bvalid    (s_axi_bvalid),
      .s_axi_bready    (s_axi_bready),
      .s_axi_arid      (s_axi_arid),
      .s_axi_araddr    (s_axi_araddr),
      .s_axi_arlen     (s_axi_arlen),
      .s_axi_arsize    (s_axi_arsize),
      .s_axi_arburst   (s_axi_arburst),
      .s_axi_arvalid   (s_axi_arvalid),
      .s_axi_arready   (s_axi_arready),
      .s_axi_rid       (s_axi_rid),
      .s_axi_rdata     (s_axi_rdata),
      .s_axi_rresp     (s_axi_rresp),
      .s_axi_rlast     (s_axi_rlast),
      .s_axi_rvalid    (s_axi_rvalid),
      .s_axi_rready    (s_axi_rready),
      .table_n         (table_n),
      .table_m         (table_m),
      .table_e         (table_e),
      .commit_req      (commit_req),
      .block_busy      (block_busy),
      .code_n          (code_n),
      .code_m          (code_m),
      .table_state     (table_state),
      .table_error     (table_error),
      .table_err_loc   (table_err_loc),
      .table_refused   (table_refused),
      .commit_done     (commit_done),
      .commit_refused  (commit_refused),
      .sel_ptr_rd_en   (sel_ptr_rd_en),
      .sel_ptr_rd_col  (sel_ptr_rd_col),
      .sel_chk_rd_en   (sel_chk_rd_en),
      .sel_chk_rd_word (sel_chk_rd_word),
      .elim_ptr_rd_en  (elim_ptr_rd_en),
      .elim_ptr_rd_col (elim_ptr_rd_col),
      .elim_chk_rd_en  (elim_chk_rd_en),
      .elim_chk_rd_word(elim_chk_rd_word),
      .out_ptr_rd_en   (out_ptr_rd_en),
      .out_ptr_rd_col  (out_ptr_rd_col),
      .out_chk_rd_en   (out_chk_rd_en),
      .out_chk_rd_word (out_chk_rd_word),
      .ptr_rd_start    (ptr_rd_start),
      .ptr_rd_end      (ptr_rd_end),
      .chk_rd_data     (chk_rd_data)
  );

  chv_osd_intake u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .code_n          (code_n),
      .code_m          (code_m),
      .table_state     (table_state),
      .table_error     (table_error),
      .set_threshold   (set_threshold),
      .set_col_limit   (set_col_limit),
      .set_lambda      (set_lambda),
      .job_ready       (job_ready),
      .job_buffer      (job_buffer),
      .job_tag         (job_tag),
      .job_rejected    (job_rejected),
      .job_error       (job_error),
      .job_threshold   (job_threshold),
      .job_col_limit   (job_col_limit),
      .job_lambda      (job_lambda),
      .job_synd        (job_synd),
      .job_hist        (job_hist),
      .sel_hard_rd_en  (sel_hard_rd_en),
      .sel_hard_rd_word(sel_hard_rd_word),
      .out_hard_rd_en  (out_hard_rd_en),
      .out_hard_rd_word(out_hard_rd_word),
      .hard_rd_data    (hard_rd_data),
      .soft_rd_en      (soft_rd_en),
      .soft_rd_word    (soft_rd_word),
      .soft_rd_data    (soft_rd_data),
      .result_done     (result_done),
      .block_busy      (block_busy),
      .buffers_used    (buffers_used),
      .first_beat      (first_beat),
      .drained         (drained)
  );

  chv_osd_select u_select (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_ready       (job_ready),
      .job_rejected    (job_rejected),
      .job_threshold   (job_threshold),
      .job_col_limit   (job_col_limit),
      .job_synd        (job_synd),
      .job_hist        (job_hist),
      .code_n          (code_n),
      .clear_done      (clear_done),
      .abort_req       (abort_req),
      .header_load     (header_load),
      .result_done     (result_done),
      .job_take        (job_take),
      .reject_start    (reject_start),
      .build_start     (build_start),
      .core_busy       (core_busy),
      .core_abort      (core_abort),
      .sel_hard_rd_en  (sel_hard_rd_en),
      .sel_hard_rd_word(sel_hard_rd_word),
      .hard_rd_data    (hard_rd_data),
      .soft_rd_en      (soft_rd_en),
      .soft_rd_word    (soft_rd_word),
      .soft_rd_data    (soft_rd_data),
      .sel_ptr_rd_en   (sel_ptr_rd_en),
      .sel_ptr_rd_col  (sel_ptr_rd_col),
      .sel_chk_rd_en   (sel_chk_rd_en),
      .sel_chk_rd_word (sel_chk_rd_word),
      .ptr_rd_start    (ptr_rd_start),
      .ptr_rd_end      (ptr_rd_end),
      .chk_rd_data     (chk_rd_data),
      .list_a_index    (list_a_index),
      .list_a_var      (list_a_var),
      .list_a_rel      (list_a_rel),
      .list_b_index    (list_b_index),
      .list_b_rel      (list_b_rel),
      .list_c_index    (list_c_index),
      .list_c_var      (list_c_var),
      .list_count      (list_count),
      .eligible_count  (eligible_count),
      .residual        (residual),
      .res_toggle_valid(res_toggle_valid),
      .res_toggle_check(res_toggle_check),
      .residual_zero   (residual_zero)
  );

  chv_osd_elim u_elim (
      .clk             (clk),
      .rst_n           (rst_n),
      .build_start     (build_start),
      .core_abort      (core_abort),
      .clear_done      (clear_done),
      .elim_done       (elim_done),
      .elim_outcome    (elim_outcome),
      .list_count      (list_count),
      .residual        (residual),
      .list_a_index    (list_a_index),
      .list_a_var      (list_a_var),
      .list_a_rel      (list_a_rel),
      .elim_ptr_rd_en  (elim_ptr_rd_en),
      .elim_ptr_rd_col (elim_ptr_rd_col),
      .elim_chk_rd_en  (elim_chk_rd_en),
      .elim_chk_rd_word(elim_chk_rd_word),
      .ptr_rd_start    (ptr_rd_start),
      .ptr_rd_end      (ptr_rd_end),
      .chk_rd_data     (chk_rd_data),
      .cols_used       (cols_used),
      .rows_used       (rows_used),
      .rank            (rank),
      .col_bits        (col_bits),
      .col_pivot       (col_pivot),
      .aug_bits        (aug_bits),
      .row_pivot       (row_pivot),
      .row_rel         (row_rel),
      .cs_rotate       (cs_rotate),
      .final_rotate    (final_rotate)
  );

  chv_osd_cs u_cs (
      .clk            (clk),
      .rst_n          (rst_n),
      .elim_done      (elim_done),
      .elim_outcome   (elim_outcome),
      .core_abort     (core_abort),
      .job_lambda     (job_lambda),
      .cs_done        (cs_done),
      .cols_used      (cols_used),
      .col_bits       (col_bits),
      .col_pivot      (col_pivot),
      .aug_bits       (aug_bits),
      .row_pivot      (row_pivot),
      .row_rel        (row_rel),
      .cs_rotate      (cs_rotate),
      .list_b_index   (list_b_index),
      .list_b_rel     (list_b_rel),
      .best_candidate (best_candidate),
      .best_cost      (best_cost),
      .cand_count     (cand_count),
      .order_used     (order_used),
      .best_rows      (best_rows),
      .best_flip_valid(best_flip_valid),
      .best_flip_index(best_flip_index)
  );

  chv_osd_out u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_take        (job_take),
      .reject_start    (reject_start),
      .elim_done       (elim_done),
      .elim_outcome    (elim_outcome),
      .cs_done         (cs_done),
      .core_abort      (core_abort),
      .job_tag         (job_tag),
      .job_error       (job_error),
      .code_n          (code_n),
      .list_count      (list_count),
      .eligible_count  (eligible_count),
      .cols_used       (cols_used),
      .rows_used       (rows_used),
      .rank            (rank),
      .col_bits        (col_bits),
      .col_pivot       (col_pivot),
      .best_candidate  (best_candidate),
      .best_cost       (best_cost),
      .cand_count      (cand_count),
      .order_used      (order_used),
      .best_rows       (best_rows),
      .best_flip_valid (best_flip_valid),
      .best_flip_index (best_flip_index),
      .final_rotate    (final_rotate),
      .list_c_index    (list_c_index),
      .list_c_var      (list_c_var),
      .out_ptr_rd_en   (out_ptr_rd_en),
      .out_ptr_rd_col  (out_ptr_rd_col),
      .out_chk_rd_en   (out_chk_rd_en),
      .out_chk_rd_word (out_chk_rd_word),
      .ptr_rd_start    (ptr_rd_start),
      .ptr_rd_end      (ptr_rd_end),
      .chk_rd_data     (chk_rd_data),
      .res_toggle_valid(res_toggle_valid),
      .res_toggle_check(res_toggle_check),
      .residual_zero   (residual_zero),
      .out_hard_rd_en  (out_hard_rd_en),
      .out_hard_rd_word(out_hard_rd_word),
      .hard_rd_data    (hard_rd_data),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tuser    (m_axis_tuser),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .header_load     (header_load),
      .result_done     (result_done),
      .result_busy     (result_busy),
      .result_status   (result_status)
  );

endmodule
