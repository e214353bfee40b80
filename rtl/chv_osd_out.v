`include "chv_osd_defs.vh"

module chv_osd_out (
    input wire clk,
    input wire rst_n,

    input wire                      job_take,
    input wire                      reject_start,
    input wire                      elim_done,
    input wire [               1:0] elim_outcome,
    input wire                      cs_done,
    input wire                      core_abort,
    input wire [`CHV_OSD_TAG_W-1:0] job_tag,
    input wire [`CHV_OSD_ERR_W-1:0] job_error,
    input wire [  `CHV_OSD_N_W-1:0] code_n,

    input  wire [     `CHV_OSD_C_W-1:0] list_count,
    input  wire [  `CHV_OSD_HIST_W-1:0] eligible_count,
    input  wire [     `CHV_OSD_C_W-1:0] cols_used,
    input  wire [     `CHV_OSD_R_W-1:0] rows_used,
    input  wire [     `CHV_OSD_C_W-1:0] rank,
    input  wire [   `CHV_OSD_R_MAX-1:0] col_bits,
    input  wire                         col_pivot,
    input  wire [  `CHV_OSD_CAND_W-1:0] best_candidate,
    input  wire [  `CHV_OSD_COST_W-1:0] best_cost,
    input  wire [  `CHV_OSD_CAND_W-1:0] cand_count,
    input  wire [`CHV_OSD_LAMBDA_W-1:0] order_used,
    input  wire [   `CHV_OSD_R_MAX-1:0] best_rows,
    input  wire [                  1:0] best_flip_valid,
    input  wire [ 2*`CHV_OSD_COL_W-1:0] best_flip_index,
    output wire                         final_rotate,

    output wire [`CHV_OSD_COL_W-1:0] list_c_index,
    input  wire [`CHV_OSD_VAR_W-1:0] list_c_var,

    output wire                                               out_ptr_rd_en,
    output wire [                         `CHV_OSD_VAR_W-1:0] out_ptr_rd_col,
    output wire                                               out_chk_rd_en,
    output wire [                    `CHV_OSD_CHK_WORD_W-1:0] out_chk_rd_word,
    input  wire [                                       15:0] ptr_rd_start,
    input  wire [                                       15:0] ptr_rd_end,
    input  wire [                                       63:0] chk_rd_data,
    output wire [               `CHV_OSD_FIELDS_PER_WORD-1:0] res_toggle_valid,
    output wire [`CHV_OSD_FIELDS_PER_WORD*`CHV_OSD_CHK_W-1:0] res_toggle_check,
    input  wire                                               residual_zero,

    output wire                            out_hard_rd_en,
    output wire [`CHV_OSD_HARD_WORD_W-1:0] out_hard_rd_word,
    input  wire [                    63:0] hard_rd_data,

    output wire [              63:0] m_axis_tdata,
    output wire [`CHV_OSD_TAG_W-1:0] m_axis_tuser,
    output wire                      m_axis_tlast,
    output wire                      m_axis_tvalid,
    input  wire                      m_axis_tready,

    output wire                         header_load,
    output wire                         result_done,
    output wire                         result_busy,
    output wire [`CHV_OSD_STATUS_W-1:0] result_status
);

  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam R_MAX = `CHV_OSD_R_MAX;
  localparam N_W = `CHV_OSD_N_W;
  localparam VAR_W = `CHV_OSD_VAR_W;
  localparam COL_W = `CHV_OSD_COL_W;
  localparam C_W = `CHV_OSD_C_W;
  localparam R_W = `CHV_OSD_R_W;
  localparam HIST_W = `CHV_OSD_HIST_W;
  localparam TAG_W = `CHV_OSD_TAG_W;
  localparam ERR_W = `CHV_OSD_ERR_W;
  localparam STATUS_W = `CHV_OSD_STATUS_W;
  localparam CAND_W = `CHV_OSD_CAND_W;
  localparam COST_W = `CHV_OSD_COST_W;
  localparam LAMBDA_W = `CHV_OSD_LAMBDA_W;
  localparam GROUPS = `CHV_OSD_GROUPS;
  localparam GROUP_ROWS = `CHV_OSD_GROUP_ROWS;
  localparam HARD_WORDS = `CHV_OSD_HARD_WORDS;
  localparam HARD_WORD_W = `CHV_OSD_HARD_WORD_W;
  localparam FIFO_DEPTH = 16;
  localparam FIFO_W = 4;

  // result states
  localparam OUT_W = 3;
  localparam [OUT_W-1:0] OUT_IDLE = 3'd0;
  localparam [OUT_W-1:0] OUT_XPASS = 3'd1;
  localparam [OUT_W-1:0] OUT_ZERO = 3'd2;
  localparam [OUT_W-1:0] OUT_HEAD0 = 3'd3;
  localparam [OUT_W-1:0] OUT_CORR = 3'd4;
  localparam [OUT_W-1:0] OUT_SEND = 3'd5;

  // bitmap clear states
  localparam CLR_IDLE = 1'b0;
  localparam CLR_RUN = 1'b1;

  reg [OUT_W-1:0] state_reg;
  reg [OUT_W-1:0] state_next;
  reg [STATUS_W-1:0] status_reg;
  reg [STATUS_W-1:0] status_next;

  integer group;

  wire [N_W-1:0] code_n_less = code_n - 1'b1;
  wire [HARD_WORD_W-1:0] word_last = code_n_less[N_W-2:6];

  // header fields from elim and select
  reg [C_W-1:0] cols_used_reg;
  reg [R_W-1:0] rows_used_reg;
  reg [C_W-1:0] rank_reg;
  reg [C_W-1:0] list_count_reg;
  reg [HIST_W-1:0] eligible_reg;
  reg [CAND_W-1:0] candidate_reg;
  reg [COST_W-1:0] cost_reg;
  reg [CAND_W-1:0] cand_count_reg;
  reg [LAMBDA_W-1:0] order_reg;

  always @(posedge clk) begin
    if (elim_done) begin
      cols_used_reg  <= cols_used;
      rows_used_reg  <= rows_used;
      rank_reg       <= rank;
      list_count_reg <= list_count;
      eligible_reg   <= eligible_count;
    end
    if (cs_done) begin
      candidate_reg  <= best_candidate;
      cost_reg       <= best_cost;
      cand_count_reg <= cand_count;
      order_reg      <= order_used;
    end
  end

  // x pass and final check
  wire xpass_done;
  wire zero_ready;

  // header load and status
  wire load_now = core_abort || reject_start || (state_reg == OUT_HEAD0);
  wire [STATUS_W-1:0] load_status = core_abort ? `CHV_OSD_ST_ABORTED :
      reject_start ? `CHV_OSD_ST_REJECTED : status_reg;
  wire load_corr = (load_status == `CHV_OSD_ST_SUCCESS) || (load_status == `CHV_OSD_ST_UNCOVERED) ||
      (load_status == `CHV_OSD_ST_UNSOLVABLE) || (load_status == `CHV_OSD_ST_INTERNAL);

  wire m_fire = m_axis_tvalid && m_axis_tready;
  wire done_beat = m_fire && m_axis_tlast;

  always @* begin
    state_next  = state_reg;
    status_next = status_reg;
    if (load_now) begin
      status_next = load_status;
      state_next  = load_corr ? OUT_CORR : OUT_SEND;
    end else begin
      case (state_reg)
        OUT_IDLE: begin
          if (elim_done && elim_outcome == `CHV_OSD_ELIM_UNCOVERED) begin
            status_next = `CHV_OSD_ST_UNCOVERED;
            state_next  = OUT_HEAD0;
          end else if (elim_done && elim_outcome == `CHV_OSD_ELIM_UNSOLVABLE) begin
            status_next = `CHV_OSD_ST_UNSOLVABLE;
            state_next  = OUT_HEAD0;
          end else if (cs_done) begin
            state_next = OUT_XPASS;
          end
        end
        OUT_XPASS: begin
          if (xpass_done) begin
            state_next = OUT_ZERO;
          end
        end
        OUT_ZERO: begin
          if (zero_ready) begin
            status_next = residual_zero ? `CHV_OSD_ST_SUCCESS : `CHV_OSD_ST_INTERNAL;
            state_next  = OUT_HEAD0;
          end
        end
        OUT_CORR, OUT_SEND: begin
          if (done_beat) begin
            state_next = OUT_IDLE;
          end
        end
        default: begin
          state_next = state_reg;
        end
      endcase
    end
  end

  // correction reads issued
  wire reads_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= OUT_IDLE;
      status_reg <= `CHV_OSD_ST_SUCCESS;
    end else begin
      state_reg  <= (state_next == OUT_CORR && reads_done) ? OUT_SEND : state_next;
      status_reg <= status_next;
    end
  end

  // header beats
  reg [63:0] beat0;
  reg [63:0] beat1;
  reg all_fields;
  reg fail_fields;

  always @* begin
    all_fields = (load_status == `CHV_OSD_ST_SUCCESS) || (load_status == `CHV_OSD_ST_INTERNAL);
    fail_fields = all_fields || (load_status == `CHV_OSD_ST_UNCOVERED) ||
        (load_status == `CHV_OSD_ST_UNSOLVABLE);
    beat0 = 64'd0;
    beat1 = 64'd0;
    beat0[`CHV_OSD_RES0_TAG_LSB+:TAG_W] = job_tag;
    beat0[`CHV_OSD_RES0_STATUS_LSB+:STATUS_W] = load_status;
    beat0[`CHV_OSD_RES0_CORR] = load_corr;
    if (load_status == `CHV_OSD_ST_REJECTED) begin
      beat0[`CHV_OSD_RES0_ERR_LSB+:ERR_W] = job_error;
    end
    if (all_fields) begin
      beat0[`CHV_OSD_RES0_CAND_LSB+:CAND_W] = candidate_reg;
      beat0[`CHV_OSD_RES0_COST_LSB+:COST_W] = cost_reg;
      beat1[`CHV_OSD_RES1_CANDS_LSB+:CAND_W] = cand_count_reg;
      beat1[`CHV_OSD_RES1_ORDER_LSB+:LAMBDA_W] = order_reg;
    end
    if (all_fields || load_status == `CHV_OSD_ST_UNSOLVABLE) begin
      beat0[`CHV_OSD_RES0_RANK_LSB+:C_W] = rank_reg;
    end
    if (fail_fields) begin
      beat0[`CHV_OSD_RES0_COLS_LSB+:C_W] = cols_used_reg;
      beat1[`CHV_OSD_RES1_ROWS_LSB+:R_W] = rows_used_reg;
      beat1[`CHV_OSD_RES1_LIST_LSB+:C_W] = list_count_reg;
      beat1[`CHV_OSD_RES1_ELIGIBLE_LSB+:HIST_W] = eligible_reg;
    end
  end

  // bitmap clear from the take
  reg clr_state_reg;
  reg [HARD_WORD_W-1:0] clr_word_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clr_state_reg <= CLR_IDLE;
      clr_word_reg  <= {HARD_WORD_W{1'b0}};
    end else if (job_take) begin
      clr_state_reg <= CLR_RUN;
      clr_word_reg  <= {HARD_WORD_W{1'b0}};
    end else if (clr_state_reg == CLR_RUN) begin
      clr_word_reg <= clr_word_reg + 1'b1;
      if (clr_word_reg == word_last) begin
        clr_state_reg <= CLR_IDLE;
      end
    end
  end

  wire clr_write = (clr_state_reg == CLR_RUN);

  // rotation and x test
  wire in_xpass = (state_reg == OUT_XPASS) && !core_abort;
  wire xpass_flush = !rst_n || core_abort || (state_reg != OUT_XPASS);

  reg [C_W-1:0] rot_count_reg;
  reg [COL_W-1:0] rot_index_reg;
  reg xtest_valid_reg;
  reg [COL_W-1:0] xtest_index_reg;
  reg xtest_used_reg;
  reg xtest_pivot_reg;
  reg xtest_flip_reg;
  reg [GROUPS-1:0] xtest_group_reg;
  reg [FIFO_W:0] col_count_reg;

  wire rot_left = (rot_count_reg != C_MAX[C_W-1:0]);
  wire rotate = in_xpass && rot_left &&
      ({1'b0, col_count_reg} + {{FIFO_W{1'b0}}, xtest_valid_reg} < FIFO_DEPTH);
  wire [COL_W-1:0] flip_index0 = best_flip_index[COL_W-1:0];
  wire [COL_W-1:0] flip_index1 = best_flip_index[COL_W+:COL_W];
  reg [GROUPS-1:0] xtest_group;
  wire [R_MAX-1:0] col_rows = col_bits & best_rows;

  always @* begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      xtest_group[group] = |col_rows[group*GROUP_ROWS+:GROUP_ROWS];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rot_count_reg <= C_MAX[C_W-1:0];
      rot_index_reg <= {COL_W{1'b0}};
    end else if (cs_done) begin
      rot_count_reg <= {C_W{1'b0}};
      rot_index_reg <= cols_used_reg[COL_W-1:0];
    end else if (rotate) begin
      rot_count_reg <= rot_count_reg + 1'b1;
      rot_index_reg <= rot_index_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (xpass_flush) begin
      xtest_valid_reg <= 1'b0;
    end else begin
      xtest_valid_reg <= rotate;
    end
  end

  always @(posedge clk) begin
    xtest_index_reg <= rot_index_reg;
    xtest_used_reg <= ({1'b0, rot_index_reg} < cols_used_reg);
    xtest_pivot_reg <= col_pivot;
    xtest_flip_reg  <= (best_flip_valid[0] && flip_index0 == rot_index_reg) ||
        (best_flip_valid[1] && flip_index1 == rot_index_reg);
    xtest_group_reg <= xtest_group;
  end

  assign final_rotate = rotate;

  wire col_push = xtest_valid_reg && xtest_used_reg &&
      ((xtest_pivot_reg && (|xtest_group_reg)) || xtest_flip_reg);

  // column fifo
  reg [COL_W-1:0] col_fifo_reg[0:FIFO_DEPTH-1];
  reg [FIFO_W-1:0] col_rd_reg;
  reg [FIFO_W-1:0] col_wr_reg;
  wire col_pop;

  always @(posedge clk) begin
    if (xpass_flush) begin
      col_count_reg <= {(FIFO_W + 1) {1'b0}};
      col_rd_reg    <= {FIFO_W{1'b0}};
      col_wr_reg    <= {FIFO_W{1'b0}};
    end else begin
      col_count_reg <= col_count_reg + {{FIFO_W{1'b0}}, col_push} - {{FIFO_W{1'b0}}, col_pop};
      if (col_push) begin
        col_wr_reg <= col_wr_reg + 1'b1;
      end
      if (col_pop) begin
        col_rd_reg <= col_rd_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (col_push) begin
      col_fifo_reg[col_wr_reg] <= xtest_index_reg;
    end
  end

  assign list_c_index = col_fifo_reg[col_rd_reg];

  // column walk, toggles of r in select
  wire col_valid = (col_count_reg != {(FIFO_W + 1) {1'b0}});
  wire walk_idle;

  chv_osd_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (in_xpass),
      .flush       (xpass_flush),
      .col_valid   (col_valid),
      .col_pop     (col_pop),
      .ptr_rd_start(ptr_rd_start),
      .ptr_rd_end  (ptr_rd_end),
      .chk_rd_en   (out_chk_rd_en),
      .chk_rd_word (out_chk_rd_word),
      .chk_rd_data (chk_rd_data),
      .tog_valid   (res_toggle_valid),
      .tog_check   (res_toggle_check),
      .idle        (walk_idle)
  );

  assign out_ptr_rd_en  = col_pop;
  assign out_ptr_rd_col = list_c_var;

  wire unused_bits = ^{code_n_less[N_W-1], code_n_less[5:0]};

  assign xpass_done = in_xpass && !rot_left && !xtest_valid_reg && !col_valid && walk_idle;

  // residual_zero is valid two cycles after the last toggle, the first cycle of OUT_ZERO
  assign zero_ready = (state_reg == OUT_ZERO);

  // output register and its two-entry buffer
  reg m_valid_reg;
  reg [63:0] m_data_reg;
  reg m_last_reg;
  reg [TAG_W-1:0] m_user_reg;
  reg [63:0] queue_data_reg[0:1];
  reg queue_last_reg[0:1];
  reg [1:0] queue_count_reg;
  reg queue_rd_reg;
  reg queue_wr_reg;
  reg busy_reg;

  reg [HARD_WORD_W-1:0] rd_word_reg;
  reg rd_left_reg;
  reg rd_wait_reg;
  reg rd_wait_last_reg;

  wire queue_pop = (queue_count_reg != 2'd0) && (!m_valid_reg || m_axis_tready);
  wire beat1_push = load_now;
  wire [63:0] bitmap_rdata;
  wire [63:0] corr_word = hard_rd_data ^ ((status_reg == `CHV_OSD_ST_SUCCESS) ? bitmap_rdata : 64'd0);
  wire data_push = rd_wait_reg;

  // the first read goes out with the header load, to avoid a gap after beat 1
  wire rd_left = load_now ? load_corr : rd_left_reg;
  wire [HARD_WORD_W-1:0] rd_word = load_now ? {HARD_WORD_W{1'b0}} : rd_word_reg;
  wire [2:0] queue_after = {1'b0, queue_count_reg} + {2'b00, beat1_push} - {2'b00, queue_pop};
  wire rd_issue = rd_left && !clr_write && (queue_after + {2'b00, rd_wait_reg} < 3'd2);
  assign reads_done = !rd_left || (rd_issue && rd_word == word_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_word_reg      <= {HARD_WORD_W{1'b0}};
      rd_left_reg      <= 1'b0;
      rd_wait_reg      <= 1'b0;
      rd_wait_last_reg <= 1'b0;
    end else begin
      if (rd_issue) begin
        rd_word_reg <= rd_word + 1'b1;
        rd_left_reg <= (rd_word != word_last);
      end else begin
        rd_word_reg <= rd_word;
        rd_left_reg <= rd_left;
      end
      rd_wait_reg      <= rd_issue;
      rd_wait_last_reg <= (rd_word == word_last);
    end
  end

  assign out_hard_rd_en   = rd_issue;
  assign out_hard_rd_word = rd_word;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_count_reg <= 2'd0;
      queue_rd_reg    <= 1'b0;
      queue_wr_reg    <= 1'b0;
    end else begin
      queue_count_reg <= queue_after[1:0] + {1'b0, data_push};
      if (beat1_push ^ data_push) begin
        queue_wr_reg <= !queue_wr_reg;
      end
      if (queue_pop) begin
        queue_rd_reg <= !queue_rd_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (beat1_push) begin
      queue_data_reg[queue_wr_reg] <= beat1;
      queue_last_reg[queue_wr_reg] <= !load_corr;
    end else if (data_push) begin
      queue_data_reg[queue_wr_reg] <= corr_word;
      queue_last_reg[queue_wr_reg] <= rd_wait_last_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
      m_last_reg  <= 1'b0;
      m_data_reg  <= 64'd0;
      m_user_reg  <= {TAG_W{1'b0}};
      busy_reg    <= 1'b0;
    end else begin
      if (load_now) begin
        m_valid_reg <= 1'b1;
        m_last_reg  <= 1'b0;
        m_data_reg  <= beat0;
        m_user_reg  <= job_tag;
      end else if (queue_pop) begin
        m_valid_reg <= 1'b1;
        m_last_reg  <= queue_last_reg[queue_rd_reg];
        m_data_reg  <= queue_data_reg[queue_rd_reg];
      end else if (m_axis_tready) begin
        m_valid_reg <= 1'b0;
      end
      if (load_now) begin
        busy_reg <= 1'b1;
      end else if (done_beat) begin
        busy_reg <= 1'b0;
      end
    end
  end

  assign m_axis_tvalid = m_valid_reg;
  assign m_axis_tdata  = m_data_reg;
  assign m_axis_tlast  = m_last_reg;
  assign m_axis_tuser  = m_user_reg;

  assign header_load   = load_now;
  assign result_done   = done_beat;
  assign result_busy   = busy_reg;
  assign result_status = status_reg;

  // correction bitmap
  wire bitmap_set = col_pop;
  wire [63:0] bitmap_bit = {63'd0, 1'b1} << list_c_var[5:0];

  chv_ram_1p #(
      .DEPTH (HARD_WORDS),
      .WIDTH (64),
      .ADDR_W(HARD_WORD_W)
  ) u_bitmap (
      .clk  (clk),
      .en   (clr_write || bitmap_set || rd_issue),
      .we   (clr_write || bitmap_set),
      .addr (clr_write ? clr_word_reg : bitmap_set ? list_c_var[VAR_W-1:6] : rd_word),
      .wdata(clr_write ? 64'd0 : {64{1'b1}}),
      .wmask(clr_write ? {64{1'b1}} : bitmap_bit),
      .rdata(bitmap_rdata)
  );

endmodule
