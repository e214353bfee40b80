`include "chv_osd_defs.vh"

module chv_osd_table_pass (
    input wire clk,
    input wire rst_n,

    // committed dimensions
    input wire                        pass_on,
    input wire [`CHV_OSD_FIELD_W-1:0] commit_n,
    input wire [`CHV_OSD_FIELD_W-1:0] commit_m,
    input wire [`CHV_OSD_FIELD_W-1:0] commit_e,

    // column reads
    input  wire [   `CHV_OSD_FIELD_W-1:0] ptr_rd_start,
    input  wire [   `CHV_OSD_FIELD_W-1:0] ptr_rd_end,
    input  wire [                   63:0] chk_rd_data,
    output wire                           pass_ptr_en,
    output wire [     `CHV_OSD_VAR_W-1:0] pass_ptr_col,
    output wire                           pass_chk_en,
    output wire [`CHV_OSD_CHK_WORD_W-1:0] pass_chk_word,

    // outcome
    output wire                        pass_end,
    output wire                        pass_fail,
    output wire [  `CHV_OSD_ERR_W-1:0] pass_error,
    output wire [`CHV_OSD_FIELD_W-1:0] pass_loc
);

  localparam FIELD_W = `CHV_OSD_FIELD_W;
  localparam VAR_W = `CHV_OSD_VAR_W;
  localparam N_W = `CHV_OSD_N_W;
  localparam CHK_W = `CHV_OSD_CHK_W;
  localparam ERR_W = `CHV_OSD_ERR_W;
  localparam CHK_WORD_W = `CHV_OSD_CHK_WORD_W;
  localparam LANES = `CHV_OSD_FIELDS_PER_WORD;
  localparam HIST_WORDS = 4;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_PTR_W = 3;
  localparam FIFO_COUNT_W = 4;
  localparam WORDS_W = 3;
  localparam START_W = CHK_WORD_W + 2;
  localparam [FIELD_W-1:0] WEIGHT_MAX = `CHV_OSD_COL_WEIGHT_MAX;

  // pointer faults carried down the pass
  localparam [1:0] PTR_OK = 2'd0;
  localparam [1:0] PTR_ORDER = 2'd1;
  localparam [1:0] PTR_END = 2'd2;
  localparam [1:0] PTR_WEIGHT = 2'd3;

  // pointer reads
  // Columns are read ahead of the word reads into a FIFO, and an issue needs a
  // free entry for every read still in flight.
  reg [N_W-1:0] issue_col_reg;
  reg q1_valid_reg;
  reg [N_W-1:0] q1_col_reg;
  reg q2_valid_reg;
  reg [N_W-1:0] q2_col_reg;
  reg [FIELD_W-1:0] q2_start_reg;
  reg [FIELD_W-1:0] q2_end_reg;
  reg q3_valid_reg;
  reg [N_W-1:0] q3_col_reg;
  reg [START_W-1:0] q3_start_reg;
  reg [2+WORDS_W-1:0] q3_end_m1_reg;
  reg [FIELD_W-1:0] q3_weight_reg;
  reg [1:0] q3_fault_reg;
  reg q3_final_fault_reg;
  reg [FIFO_COUNT_W-1:0] fifo_count_reg;

  wire [FIFO_COUNT_W-1:0] in_flight;
  wire issue;

  assign in_flight = {{(FIFO_COUNT_W - 1) {1'b0}}, q1_valid_reg} +
      {{(FIFO_COUNT_W - 1) {1'b0}}, q2_valid_reg} + {{(FIFO_COUNT_W - 1) {1'b0}}, q3_valid_reg};
  assign issue = pass_on & (issue_col_reg < commit_n[N_W-1:0]) &
      (fifo_count_reg + in_flight < FIFO_DEPTH);
  assign pass_ptr_en = issue;
  assign pass_ptr_col = issue_col_reg[VAR_W-1:0];

  // pointer checks, the order fault first
  wire [1:0] q2_fault;
  wire q3_weight_over;
  wire q3_last;

  assign q2_fault = (q2_end_reg < q2_start_reg) ? PTR_ORDER :
      (q2_end_reg > commit_e) ? PTR_END : PTR_OK;
  assign q3_weight_over = (q3_weight_reg > WEIGHT_MAX);
  assign q3_last = (q3_col_reg == commit_n[N_W-1:0] - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || !pass_on) begin
      issue_col_reg <= {N_W{1'b0}};
      q1_valid_reg  <= 1'b0;
      q2_valid_reg  <= 1'b0;
      q3_valid_reg  <= 1'b0;
    end else begin
      if (issue) begin
        issue_col_reg <= issue_col_reg + 1'b1;
      end
      q1_valid_reg <= issue;
      q2_valid_reg <= q1_valid_reg;
      q3_valid_reg <= q2_valid_reg;
    end
  end

  always @(posedge clk) begin
    q1_col_reg <= issue_col_reg;
    q2_col_reg <= q1_col_reg;
    q2_start_reg <= ptr_rd_start;
    q2_end_reg <= ptr_rd_end;
    q3_col_reg <= q2_col_reg;
    q3_start_reg <= q2_start_reg[START_W-1:0];
    q3_end_m1_reg <= q2_end_reg[2+WORDS_W-1:0] - 1'b1;
    q3_weight_reg <= q2_end_reg - q2_start_reg;
    q3_fault_reg <= q2_fault;
    q3_final_fault_reg <= (q2_end_reg != commit_e);
  end

  // column FIFO
  localparam ENTRY_W = N_W + 1 + 2 + 1 + CHK_WORD_W + WORDS_W + 2 + 2 + 1;

  reg [ENTRY_W-1:0] fifo_entry[0:FIFO_DEPTH-1];
  reg [FIFO_PTR_W-1:0] fifo_wr_reg;
  reg [FIFO_PTR_W-1:0] fifo_rd_reg;

  wire [ENTRY_W-1:0] push_entry;
  wire [ENTRY_W-1:0] head_entry;
  wire fifo_push;
  wire fifo_pop;
  wire [1:0] push_fault;
  wire [WORDS_W-1:0] push_words;

  assign push_fault = (q3_fault_reg != PTR_OK) ? q3_fault_reg : q3_weight_over ? PTR_WEIGHT : PTR_OK;
  assign push_words = q3_end_m1_reg[2+:WORDS_W] - q3_start_reg[2+:WORDS_W] + 1'b1;
  assign push_entry = {
    q3_col_reg,
    q3_last,
    push_fault,
    (q3_weight_reg == {FIELD_W{1'b0}}),
    q3_start_reg[2+:CHK_WORD_W],
    push_words,
    q3_start_reg[1:0],
    q3_end_m1_reg[1:0],
    q3_last & q3_final_fault_reg
  };
  assign fifo_push = q3_valid_reg;
  assign head_entry = fifo_entry[fifo_rd_reg];

  always @(posedge clk) begin
    if (!rst_n || !pass_on) begin
      fifo_wr_reg <= {FIFO_PTR_W{1'b0}};
      fifo_rd_reg <= {FIFO_PTR_W{1'b0}};
      fifo_count_reg <= {FIFO_COUNT_W{1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_reg <= fifo_wr_reg + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_reg <= fifo_rd_reg + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count_reg <= fifo_count_reg + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_reg <= fifo_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_entry[fifo_wr_reg] <= push_entry;
    end
  end

  // word reads
  // One column a time, one word a cycle, a column of weight 0 or with a pointer
  // fault in a single cycle. A pointer fault stops the reads.
  reg cur_valid_reg;
  reg cur_halt_reg;
  reg [N_W-1:0] cur_col_reg;
  reg cur_last_reg;
  reg [1:0] cur_fault_reg;
  reg cur_zero_reg;
  reg [CHK_WORD_W-1:0] cur_word_reg;
  reg [WORDS_W-1:0] cur_left_reg;
  reg [1:0] cur_lo_reg;
  reg [1:0] cur_hi_reg;
  reg cur_final_fault_reg;
  reg cur_first_reg;

  wire cur_words;
  wire cur_more;
  wire cur_final_word;
  wire [1:0] cur_lo;
  wire [1:0] cur_hi;
  wire [LANES-1:0] cur_mask;

  assign cur_words = cur_valid_reg & (cur_fault_reg == PTR_OK) & ~cur_zero_reg;
  assign cur_more = cur_words & (cur_left_reg != {{(WORDS_W - 1) {1'b0}}, 1'b1});
  assign cur_final_word = ~cur_more;
  assign cur_lo = cur_first_reg ? cur_lo_reg : 2'd0;
  assign cur_hi = cur_final_word ? cur_hi_reg : 2'd3;

  assign cur_mask = {LANES{cur_words}} & ({LANES{1'b1}} << cur_lo) &
      ({LANES{1'b1}} >> (2'd3 - cur_hi));

  assign fifo_pop = pass_on & ~cur_halt_reg & (fifo_count_reg != {FIFO_COUNT_W{1'b0}}) &
      (~cur_valid_reg | (cur_final_word & (cur_fault_reg == PTR_OK)));
  assign pass_chk_en = pass_on & ~cur_halt_reg & cur_words;
  assign pass_chk_word = cur_word_reg;

  always @(posedge clk) begin
    if (!rst_n || !pass_on) begin
      cur_valid_reg <= 1'b0;
      cur_halt_reg  <= 1'b0;
    end else if (!cur_halt_reg) begin
      if (cur_valid_reg && cur_fault_reg != PTR_OK) begin
        cur_valid_reg <= 1'b0;
        cur_halt_reg  <= 1'b1;
      end else if (cur_more) begin
        cur_valid_reg <= 1'b1;
      end else begin
        cur_valid_reg <= fifo_pop;
      end
    end
  end

  always @(posedge clk) begin
    if (fifo_pop) begin
      {cur_col_reg,
       cur_last_reg,
       cur_fault_reg,
       cur_zero_reg,
       cur_word_reg,
       cur_left_reg,
       cur_lo_reg,
       cur_hi_reg,
       cur_final_fault_reg} <= head_entry;
      cur_first_reg <= 1'b1;
    end else if (cur_more) begin
      cur_word_reg  <= cur_word_reg + 1'b1;
      cur_left_reg  <= cur_left_reg - 1'b1;
      cur_first_reg <= 1'b0;
    end
  end

  // range stage on the word read
  reg s1_valid_reg;
  reg s1_token_reg;
  reg [1:0] s1_fault_reg;
  reg [LANES-1:0] s1_mask_reg;
  reg s1_first_reg;
  reg [N_W-1:0] s1_col_reg;
  reg s1_final_reg;
  reg s1_final_fault_reg;

  reg s2_valid_reg;
  reg s2_token_reg;
  reg [1:0] s2_fault_reg;
  reg [LANES-1:0] s2_mask_reg;
  reg [LANES-1:0] s2_range_reg;
  reg [LANES*CHK_W-1:0] s2_check_reg;
  reg s2_first_reg;
  reg [N_W-1:0] s2_col_reg;
  reg s2_final_reg;
  reg s2_final_fault_reg;

  reg s3_valid_reg;
  reg s3_token_reg;
  reg [1:0] s3_fault_reg;
  reg [LANES-1:0] s3_range_reg;
  reg [LANES-1:0] s3_repeat_reg;
  reg [N_W-1:0] s3_col_reg;
  reg s3_final_reg;
  reg s3_final_fault_reg;

  wire cur_emit;

  assign cur_emit = pass_on & ~cur_halt_reg & cur_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || !pass_on) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= cur_emit;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s1_token_reg <= (cur_fault_reg != PTR_OK);
    s1_fault_reg <= cur_fault_reg;
    s1_mask_reg <= cur_mask;
    s1_first_reg <= cur_first_reg;
    s1_col_reg <= cur_col_reg;
    s1_final_reg <= cur_last_reg & cur_final_word;
    s1_final_fault_reg <= cur_final_fault_reg;
  end

  wire [LANES-1:0] s1_range;
  wire [LANES*CHK_W-1:0] s1_check;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_range
      assign s1_range[lane] = (chk_rd_data[FIELD_W*lane+:FIELD_W] >= commit_m);
      assign s1_check[CHK_W*lane+:CHK_W] = chk_rd_data[FIELD_W*lane+:CHK_W];
    end
  endgenerate

  always @(posedge clk) begin
    s2_token_reg <= s1_token_reg;
    s2_fault_reg <= s1_fault_reg;
    s2_mask_reg <= s1_mask_reg;
    s2_range_reg <= s1_range & s1_mask_reg;
    s2_check_reg <= s1_check;
    s2_first_reg <= s1_first_reg;
    s2_col_reg <= s1_col_reg;
    s2_final_reg <= s1_final_reg;
    s2_final_fault_reg <= s1_final_fault_reg;
  end

  // repeat stage against the earlier words of the column
  // An index at or above M faults on its range first, so the low CHK_W bits
  // are enough for the repeat test.
  reg [LANES*CHK_W-1:0] hist_check_reg[0:HIST_WORDS-1];
  reg [LANES-1:0] hist_valid_reg[0:HIST_WORDS-1];

  reg [LANES-1:0] s2_repeat;
  integer this_lane;
  integer other_lane;
  integer hist_word;

  always @* begin
    s2_repeat = {LANES{1'b0}};
    for (this_lane = 0; this_lane < LANES; this_lane = this_lane + 1) begin
      for (other_lane = 0; other_lane < this_lane; other_lane = other_lane + 1) begin
        if (s2_mask_reg[other_lane] &&
            s2_check_reg[CHK_W*this_lane+:CHK_W] == s2_check_reg[CHK_W*other_lane+:CHK_W]) begin
          s2_repeat[this_lane] = 1'b1;
        end
      end
      for (hist_word = 0; hist_word < HIST_WORDS; hist_word = hist_word + 1) begin
        for (other_lane = 0; other_lane < LANES; other_lane = other_lane + 1) begin
          if (!s2_first_reg && hist_valid_reg[hist_word][other_lane] &&
              s2_check_reg[CHK_W*this_lane+:CHK_W] ==
              hist_check_reg[hist_word][CHK_W*other_lane+:CHK_W]) begin
            s2_repeat[this_lane] = 1'b1;
          end
        end
      end
    end
    s2_repeat = s2_repeat & s2_mask_reg;
  end

  wire s2_word;

  assign s2_word = s2_valid_reg & ~s2_token_reg & (s2_mask_reg != {LANES{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || !pass_on) begin
      for (hist_word = 0; hist_word < HIST_WORDS; hist_word = hist_word + 1) begin
        hist_valid_reg[hist_word] <= {LANES{1'b0}};
      end
    end else if (s2_word) begin
      hist_valid_reg[0] <= s2_mask_reg;
      for (hist_word = 1; hist_word < HIST_WORDS; hist_word = hist_word + 1) begin
        hist_valid_reg[hist_word] <= s2_first_reg ? {LANES{1'b0}} : hist_valid_reg[hist_word-1];
      end
    end
  end

  always @(posedge clk) begin
    if (s2_word) begin
      hist_check_reg[0] <= s2_check_reg;
      for (hist_word = 1; hist_word < HIST_WORDS; hist_word = hist_word + 1) begin
        hist_check_reg[hist_word] <= hist_check_reg[hist_word-1];
      end
    end
  end

  always @(posedge clk) begin
    s3_token_reg <= s2_token_reg;
    s3_fault_reg <= s2_fault_reg;
    s3_range_reg <= s2_range_reg;
    s3_repeat_reg <= s2_repeat;
    s3_col_reg <= s2_col_reg;
    s3_final_reg <= s2_final_reg;
    s3_final_fault_reg <= s2_final_fault_reg;
  end

  // first fault in edge order
  reg s3_lane_fault;
  reg [ERR_W-1:0] s3_lane_error;
  integer fault_lane;

  always @* begin
    s3_lane_fault = 1'b0;
    s3_lane_error = `CHV_OSD_ERR_CHECK_RANGE;
    for (fault_lane = LANES - 1; fault_lane >= 0; fault_lane = fault_lane - 1) begin
      if (s3_range_reg[fault_lane] || s3_repeat_reg[fault_lane]) begin
        s3_lane_fault = 1'b1;
        s3_lane_error = s3_range_reg[fault_lane] ? `CHV_OSD_ERR_CHECK_RANGE :
            `CHV_OSD_ERR_CHECK_REPEAT;
      end
    end
  end

  reg [ERR_W-1:0] token_error;

  always @* begin
    case (s3_fault_reg)
      PTR_ORDER: token_error = `CHV_OSD_ERR_POINTER_ORDER;
      PTR_END:   token_error = `CHV_OSD_ERR_POINTER_END;
      default:   token_error = `CHV_OSD_ERR_WEIGHT;
    endcase
  end

  wire s3_column_fault;

  assign s3_column_fault = s3_token_reg | s3_lane_fault;
  assign pass_end = pass_on & s3_valid_reg & (s3_column_fault | s3_final_reg);
  assign pass_fail = s3_column_fault | s3_final_fault_reg;
  assign pass_error = s3_token_reg ? token_error : s3_lane_fault ? s3_lane_error :
      s3_final_fault_reg ? `CHV_OSD_ERR_POINTER_END : `CHV_OSD_ERR_NONE;
  assign pass_loc = s3_column_fault ? {{(FIELD_W - N_W) {1'b0}}, s3_col_reg} :
      s3_final_fault_reg ? commit_n : {FIELD_W{1'b0}};

endmodule
