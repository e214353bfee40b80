`include "chv_osd_defs.vh"

module chv_osd_intake (
    input wire clk,
    input wire rst_n,

    input  wire [              63:0] s_axis_tdata,
    input  wire [`CHV_OSD_TAG_W-1:0] s_axis_tuser,
    input  wire                      s_axis_tlast,
    input  wire                      s_axis_tvalid,
    output wire                      s_axis_tready,

    input wire [     `CHV_OSD_N_W-1:0] code_n,
    input wire [     `CHV_OSD_M_W-1:0] code_m,
    input wire [                  1:0] table_state,
    input wire [   `CHV_OSD_ERR_W-1:0] table_error,
    input wire [`CHV_OSD_THRESH_W-1:0] set_threshold,
    input wire [ `CHV_OSD_LIMIT_W-1:0] set_col_limit,
    input wire [`CHV_OSD_LAMBDA_W-1:0] set_lambda,

    output wire                                     job_ready,
    output wire                                     job_buffer,
    output wire [               `CHV_OSD_TAG_W-1:0] job_tag,
    output wire                                     job_rejected,
    output wire [               `CHV_OSD_ERR_W-1:0] job_error,
    output wire [            `CHV_OSD_THRESH_W-1:0] job_threshold,
    output wire [             `CHV_OSD_LIMIT_W-1:0] job_col_limit,
    output wire [            `CHV_OSD_LAMBDA_W-1:0] job_lambda,
    output wire [               `CHV_OSD_M_MAX-1:0] job_synd,
    output wire [`CHV_OSD_BINS*`CHV_OSD_HIST_W-1:0] job_hist,

    input  wire                            sel_hard_rd_en,
    input  wire [`CHV_OSD_HARD_WORD_W-1:0] sel_hard_rd_word,
    input  wire                            out_hard_rd_en,
    input  wire [`CHV_OSD_HARD_WORD_W-1:0] out_hard_rd_word,
    output wire [                    63:0] hard_rd_data,
    input  wire                            soft_rd_en,
    input  wire [`CHV_OSD_SOFT_WORD_W-1:0] soft_rd_word,
    output wire [                    63:0] soft_rd_data,

    input  wire       result_done,
    output wire       block_busy,
    output wire [1:0] buffers_used,
    output wire       first_beat,
    output wire       drained
);

  localparam M_MAX = `CHV_OSD_M_MAX;
  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam N_W = `CHV_OSD_N_W;
  localparam M_W = `CHV_OSD_M_W;
  localparam BINS = `CHV_OSD_BINS;
  localparam HIST_W = `CHV_OSD_HIST_W;
  localparam REL_W = `CHV_OSD_REL_W;
  localparam LANES = `CHV_OSD_SOFT_PER_WORD;
  localparam TAG_W = `CHV_OSD_TAG_W;
  localparam ERR_W = `CHV_OSD_ERR_W;
  localparam THRESH_W = `CHV_OSD_THRESH_W;
  localparam LIMIT_W = `CHV_OSD_LIMIT_W;
  localparam LAMBDA_W = `CHV_OSD_LAMBDA_W;
  localparam SYND_WORDS = `CHV_OSD_SYND_WORDS;
  localparam SYND_WORD_W = `CHV_OSD_SYND_WORD_W;
  localparam SOFT_WORDS = `CHV_OSD_SOFT_WORDS;
  localparam SOFT_WORD_W = `CHV_OSD_SOFT_WORD_W;
  localparam HARD_WORDS = `CHV_OSD_HARD_WORDS;
  localparam HARD_WORD_W = `CHV_OSD_HARD_WORD_W;
  localparam COUNT_W = 4;

  // intake states
  localparam IN_W = 2;
  localparam [IN_W-1:0] IN_BOUNDARY = 2'd0;
  localparam [IN_W-1:0] IN_SYND = 2'd1;
  localparam [IN_W-1:0] IN_SOFT = 2'd2;
  localparam [IN_W-1:0] IN_DRAIN = 2'd3;

  reg [IN_W-1:0] state_reg;
  reg [IN_W-1:0] state_next;
  reg tready_reg;
  reg packet_buf_reg;
  reg [SYND_WORD_W-1:0] synd_index_reg;
  reg [SOFT_WORD_W-1:0] soft_index_reg;

  reg [1:0] used_reg;
  reg [1:0] complete_reg;
  reg fill_reg;
  reg head_reg;

  reg [TAG_W-1:0] tag_reg[0:1];
  reg rejected_reg[0:1];
  reg [ERR_W-1:0] error_reg[0:1];
  reg [THRESH_W-1:0] threshold_reg[0:1];
  reg [LIMIT_W-1:0] col_limit_reg[0:1];
  reg [LAMBDA_W-1:0] lambda_reg[0:1];
  reg [M_MAX-1:0] synd_reg[0:1];
  reg [BINS*HIST_W-1:0] hist_reg[0:1];

  integer lane;
  integer bin;
  integer word;
  integer buffer;

  // packet geometry
  wire [N_W-1:0] code_n_less = code_n - 1'b1;
  wire [M_W-1:0] code_m_less = code_m - 1'b1;
  wire [SYND_WORD_W-1:0] synd_last = code_m_less[M_W-2:6];
  wire [SOFT_WORD_W-1:0] soft_last = code_n_less[N_W-2:3];
  wire unused_bits = ^{code_n_less[N_W-1], code_n_less[2:0], code_m_less[M_W-1], code_m_less[5:0]};

  // beat decode
  wire accept = s_axis_tvalid && tready_reg;
  wire at_boundary = (state_reg == IN_BOUNDARY);
  wire beat_first = accept && at_boundary;
  wire beat_buf = at_boundary ? fill_reg : packet_buf_reg;

  wire table_ok = (table_state == `CHV_OSD_TABLE_COMMITTED);
  wire settings_ok = (set_col_limit != {LIMIT_W{1'b0}}) &&
      (set_col_limit <= C_MAX) && (set_lambda <= `CHV_OSD_LAMBDA_MAX);
  wire [ERR_W-1:0] early_error = !table_ok ?
      ((table_state == `CHV_OSD_TABLE_FAILED) ? table_error : `CHV_OSD_ERR_NOT_COMMITTED) :
      `CHV_OSD_ERR_SETTINGS;
  wire early_reject = !table_ok || !settings_ok;

  wire synd_first_write = beat_first && !early_reject;
  wire synd_write = synd_first_write || (accept && state_reg == IN_SYND);
  wire [SYND_WORD_W-1:0] synd_word = at_boundary ? {SYND_WORD_W{1'b0}} : synd_index_reg;
  wire soft_write = accept && (state_reg == IN_SOFT);
  wire soft_at_last = (soft_index_reg == soft_last);

  wire finish_short = accept && s_axis_tlast &&
      ((synd_first_write) || (state_reg == IN_SYND) || (state_reg == IN_SOFT && !soft_at_last));
  wire finish_long = soft_write && soft_at_last && !s_axis_tlast;
  wire finish = accept && s_axis_tlast;
  wire finish_rejected = finish && (at_boundary || (state_reg == IN_DRAIN) || finish_short);

  // state machine
  always @* begin
    state_next = state_reg;
    case (state_reg)
      IN_BOUNDARY: begin
        if (accept && !s_axis_tlast) begin
          if (early_reject) begin
            state_next = IN_DRAIN;
          end else if (synd_last == {SYND_WORD_W{1'b0}}) begin
            state_next = IN_SOFT;
          end else begin
            state_next = IN_SYND;
          end
        end
      end
      IN_SYND: begin
        if (accept) begin
          if (s_axis_tlast) begin
            state_next = IN_BOUNDARY;
          end else if (synd_index_reg == synd_last) begin
            state_next = IN_SOFT;
          end
        end
      end
      IN_SOFT: begin
        if (accept) begin
          if (s_axis_tlast) begin
            state_next = IN_BOUNDARY;
          end else if (soft_at_last) begin
            state_next = IN_DRAIN;
          end
        end
      end
      default: begin
        if (accept && s_axis_tlast) begin
          state_next = IN_BOUNDARY;
        end
      end
    endcase
  end

  // buffer occupancy
  reg [1:0] used_next;
  reg [1:0] complete_next;

  always @* begin
    used_next = used_reg;
    complete_next = complete_reg;
    if (result_done) begin
      used_next[head_reg] = 1'b0;
      complete_next[head_reg] = 1'b0;
    end
    if (beat_first) begin
      used_next[fill_reg] = 1'b1;
      complete_next[fill_reg] = 1'b0;
    end
    if (finish) begin
      complete_next[beat_buf] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= IN_BOUNDARY;
      tready_reg     <= 1'b0;
      packet_buf_reg <= 1'b0;
      synd_index_reg <= {SYND_WORD_W{1'b0}};
      soft_index_reg <= {SOFT_WORD_W{1'b0}};
      used_reg       <= 2'b00;
      complete_reg   <= 2'b00;
      fill_reg       <= 1'b0;
      head_reg       <= 1'b0;
    end else begin
      state_reg    <= state_next;
      tready_reg   <= (state_next != IN_BOUNDARY) || (used_next != 2'b11);
      used_reg     <= used_next;
      complete_reg <= complete_next;
      if (beat_first) begin
        packet_buf_reg <= fill_reg;
        fill_reg       <= !fill_reg;
        synd_index_reg <= {{(SYND_WORD_W - 1) {1'b0}}, 1'b1};
      end else if (accept && state_reg == IN_SYND) begin
        synd_index_reg <= synd_index_reg + 1'b1;
      end
      if (state_next == IN_SOFT && state_reg != IN_SOFT) begin
        soft_index_reg <= {SOFT_WORD_W{1'b0}};
      end else if (soft_write) begin
        soft_index_reg <= soft_index_reg + 1'b1;
      end
      if (result_done) begin
        head_reg <= !head_reg;
      end
    end
  end

  assign s_axis_tready = tready_reg;

  // job fields, sampled at the first beat
  always @(posedge clk) begin
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin
      if (!rst_n) begin
        tag_reg[buffer]       <= {TAG_W{1'b0}};
        rejected_reg[buffer]  <= 1'b0;
        error_reg[buffer]     <= `CHV_OSD_ERR_NONE;
        threshold_reg[buffer] <= {THRESH_W{1'b0}};
        col_limit_reg[buffer] <= {LIMIT_W{1'b0}};
        lambda_reg[buffer]    <= {LAMBDA_W{1'b0}};
      end else if (beat_first && fill_reg == buffer[0]) begin
        tag_reg[buffer] <= s_axis_tuser;
        threshold_reg[buffer] <= set_threshold;
        col_limit_reg[buffer] <= set_col_limit;
        lambda_reg[buffer] <= set_lambda;
        rejected_reg[buffer] <= early_reject || s_axis_tlast;
        error_reg[buffer]     <= early_reject ? early_error :
            s_axis_tlast ? `CHV_OSD_ERR_SHORT : `CHV_OSD_ERR_NONE;
      end else if (packet_buf_reg == buffer[0] && !at_boundary && state_reg != IN_DRAIN) begin
        if (finish_short) begin
          rejected_reg[buffer] <= 1'b1;
          error_reg[buffer]    <= `CHV_OSD_ERR_SHORT;
        end else if (finish_long) begin
          rejected_reg[buffer] <= 1'b1;
          error_reg[buffer]    <= `CHV_OSD_ERR_LONG;
        end
      end
    end
  end

  // syndrome words, pad bits cleared
  wire [63:0] synd_pad_mask = ({1'b0, synd_word} < code_m[M_W-1:6]) ? {64{1'b1}} :
      ({1'b0, synd_word} == code_m[M_W-1:6]) ? ~({64{1'b1}} << code_m[5:0]) : 64'd0;

  always @(posedge clk) begin
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin
      for (word = 0; word < SYND_WORDS; word = word + 1) begin
        if (synd_write && beat_buf == buffer[0] && synd_word == word[SYND_WORD_W-1:0]) begin
          synd_reg[buffer][word*64+:64] <= s_axis_tdata & synd_pad_mask;
        end else if (synd_first_write && beat_buf == buffer[0]) begin
          synd_reg[buffer][word*64+:64] <= 64'd0;
        end
      end
    end
  end

  // soft beat lanes
  wire [SOFT_WORD_W:0] soft_full_words = code_n[N_W-1:3];
  wire [SOFT_WORD_W:0] soft_index_wide = {1'b0, soft_index_reg};
  reg [LANES-1:0] lane_valid;
  reg [LANES*REL_W-1:0] lane_rel;
  reg [LANES-1:0] lane_sign;
  reg [63:0] soft_clean;
  reg [7:0] soft_value;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_valid[lane] = (soft_index_wide < soft_full_words) ||
          ((soft_index_wide == soft_full_words) && (lane < code_n[2:0]));
      soft_value = s_axis_tdata[lane*8+:8];
      lane_sign[lane] = soft_value[7] && lane_valid[lane];
      if (soft_value == 8'h80) begin
        lane_rel[lane*REL_W+:REL_W] = `CHV_OSD_REL_MAX;
      end else if (soft_value[7]) begin
        lane_rel[lane*REL_W+:REL_W] = ~soft_value[REL_W-1:0] + 1'b1;
      end else begin
        lane_rel[lane*REL_W+:REL_W] = soft_value[REL_W-1:0];
      end
      soft_clean[lane*8+:8] = lane_valid[lane] ? soft_value : 8'd0;
    end
  end

  // soft and hard memories
  wire [2:0] hard_byte = soft_index_reg[2:0];
  wire [HARD_WORD_W-1:0] hard_write_word = soft_index_reg[SOFT_WORD_W-1:3];
  wire [63:0] hard_wdata = {56'd0, lane_sign} << {hard_byte, 3'b000};
  wire [63:0] hard_wmask = (hard_byte == 3'd0) ? {64{1'b1}} : ({56'd0, 8'hFF} << {hard_byte, 3'b000});

  wire hard_rd_en = sel_hard_rd_en || out_hard_rd_en;
  wire [HARD_WORD_W-1:0] hard_rd_word = sel_hard_rd_en ? sel_hard_rd_word : out_hard_rd_word;

  reg hard_rd_buf_reg;
  reg soft_rd_buf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hard_rd_buf_reg <= 1'b0;
      soft_rd_buf_reg <= 1'b0;
    end else begin
      if (hard_rd_en) begin
        hard_rd_buf_reg <= head_reg;
      end
      if (soft_rd_en) begin
        soft_rd_buf_reg <= head_reg;
      end
    end
  end

  wire [63:0] hard_rdata[0:1];
  wire [63:0] soft_rdata[0:1];

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_buffer
      wire soft_we = soft_write && (packet_buf_reg == g);
      wire hard_re = hard_rd_en && (head_reg == g);
      wire soft_re = soft_rd_en && (head_reg == g);

      chv_ram_1p #(
          .DEPTH (SOFT_WORDS),
          .WIDTH (64),
          .ADDR_W(SOFT_WORD_W)
      ) u_soft (
          .clk  (clk),
          .en   (soft_we || soft_re),
          .we   (soft_we),
          .addr (soft_we ? soft_index_reg : soft_rd_word),
          .wdata(soft_clean),
          .wmask({64{1'b1}}),
          .rdata(soft_rdata[g])
      );

      chv_ram_1p #(
          .DEPTH (HARD_WORDS),
          .WIDTH (64),
          .ADDR_W(HARD_WORD_W)
      ) u_hard (
          .clk  (clk),
          .en   (soft_we || hard_re),
          .we   (soft_we),
          .addr (soft_we ? hard_write_word : hard_rd_word),
          .wdata(hard_wdata),
          .wmask(hard_wmask),
          .rdata(hard_rdata[g])
      );
    end
  endgenerate

  assign hard_rd_data = hard_rdata[hard_rd_buf_reg];
  assign soft_rd_data = soft_rdata[soft_rd_buf_reg];

  // histogram pipeline
  reg hist_lanes_valid_reg;
  reg hist_lanes_buf_reg;
  reg [LANES-1:0] hist_lane_valid_reg;
  reg [LANES*REL_W-1:0] hist_lane_rel_reg;
  reg hist_count_valid_reg;
  reg hist_count_buf_reg;
  reg [BINS*COUNT_W-1:0] hist_count_reg;
  reg [BINS*COUNT_W-1:0] hist_count;

  always @* begin
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      hist_count[bin*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (hist_lane_valid_reg[lane] && hist_lane_rel_reg[lane*REL_W+:REL_W] == bin[REL_W-1:0]) begin
          hist_count[bin*COUNT_W+:COUNT_W] = hist_count[bin*COUNT_W+:COUNT_W] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_lanes_valid_reg <= 1'b0;
      hist_lanes_buf_reg   <= 1'b0;
      hist_count_valid_reg <= 1'b0;
      hist_count_buf_reg   <= 1'b0;
    end else begin
      hist_lanes_valid_reg <= soft_write;
      hist_lanes_buf_reg   <= packet_buf_reg;
      hist_count_valid_reg <= hist_lanes_valid_reg;
      hist_count_buf_reg   <= hist_lanes_buf_reg;
    end
  end

  always @(posedge clk) begin
    hist_lane_valid_reg <= lane_valid;
    hist_lane_rel_reg   <= lane_rel;
    hist_count_reg      <= hist_count;
  end

  // one adder per bin, shared by both buffers
  wire [BINS*HIST_W-1:0] hist_base = hist_reg[hist_count_buf_reg];
  reg  [BINS*HIST_W-1:0] hist_sum;

  always @* begin
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      hist_sum[bin*HIST_W+:HIST_W] = hist_base[bin*HIST_W+:HIST_W] +
          {{(HIST_W - COUNT_W) {1'b0}}, hist_count_reg[bin*COUNT_W+:COUNT_W]};
    end
  end

  always @(posedge clk) begin
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin
      if (synd_first_write && beat_buf == buffer[0]) begin
        hist_reg[buffer] <= {(BINS * HIST_W) {1'b0}};
      end else if (hist_count_valid_reg && hist_count_buf_reg == buffer[0]) begin
        hist_reg[buffer] <= hist_sum;
      end
    end
  end

  // head job
  assign job_ready = complete_reg[head_reg];
  assign job_buffer = head_reg;
  assign job_tag = tag_reg[head_reg];
  assign job_rejected = rejected_reg[head_reg];
  assign job_error = error_reg[head_reg];
  assign job_threshold = threshold_reg[head_reg];
  assign job_col_limit = col_limit_reg[head_reg];
  assign job_lambda = lambda_reg[head_reg];
  assign job_synd = synd_reg[head_reg];
  assign job_hist = hist_reg[head_reg];

  // occupancy seen by the table and the registers
  wire [1:0] used_now = used_reg | ({1'b0, beat_first} << fill_reg);

  assign block_busy = |used_now;
  assign buffers_used = {1'b0, used_now[0]} + {1'b0, used_now[1]};
  assign first_beat = beat_first;
  assign drained = finish_rejected;

endmodule
