`include "chv_osd_defs.vh"

module chv_osd_select (
    input wire clk,
    input wire rst_n,

    input wire                                     job_ready,
    input wire                                     job_rejected,
    input wire [            `CHV_OSD_THRESH_W-1:0] job_threshold,
    input wire [             `CHV_OSD_LIMIT_W-1:0] job_col_limit,
    input wire [               `CHV_OSD_M_MAX-1:0] job_synd,
    input wire [`CHV_OSD_BINS*`CHV_OSD_HIST_W-1:0] job_hist,
    input wire [                 `CHV_OSD_N_W-1:0] code_n,
    input wire                                     clear_done,

    input  wire abort_req,
    input  wire header_load,
    input  wire result_done,
    output wire job_take,
    output wire reject_start,
    output wire build_start,
    output wire core_busy,
    output wire core_abort,

    output wire                            sel_hard_rd_en,
    output wire [`CHV_OSD_HARD_WORD_W-1:0] sel_hard_rd_word,
    input  wire [                    63:0] hard_rd_data,
    output wire                            soft_rd_en,
    output wire [`CHV_OSD_SOFT_WORD_W-1:0] soft_rd_word,
    input  wire [                    63:0] soft_rd_data,

    output wire                           sel_ptr_rd_en,
    output wire [     `CHV_OSD_VAR_W-1:0] sel_ptr_rd_col,
    output wire                           sel_chk_rd_en,
    output wire [`CHV_OSD_CHK_WORD_W-1:0] sel_chk_rd_word,
    input  wire [                   15:0] ptr_rd_start,
    input  wire [                   15:0] ptr_rd_end,
    input  wire [                   63:0] chk_rd_data,

    input  wire [ `CHV_OSD_COL_W-1:0] list_a_index,
    output wire [ `CHV_OSD_VAR_W-1:0] list_a_var,
    output wire [ `CHV_OSD_REL_W-1:0] list_a_rel,
    input  wire [ `CHV_OSD_COL_W-1:0] list_b_index,
    output wire [ `CHV_OSD_REL_W-1:0] list_b_rel,
    input  wire [ `CHV_OSD_COL_W-1:0] list_c_index,
    output wire [ `CHV_OSD_VAR_W-1:0] list_c_var,
    output wire [   `CHV_OSD_C_W-1:0] list_count,
    output wire [`CHV_OSD_HIST_W-1:0] eligible_count,

    output wire [                         `CHV_OSD_M_MAX-1:0] residual,
    input  wire [               `CHV_OSD_FIELDS_PER_WORD-1:0] res_toggle_valid,
    input  wire [`CHV_OSD_FIELDS_PER_WORD*`CHV_OSD_CHK_W-1:0] res_toggle_check,
    output wire                                               residual_zero
);

  localparam M_MAX = `CHV_OSD_M_MAX;
  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam N_W = `CHV_OSD_N_W;
  localparam VAR_W = `CHV_OSD_VAR_W;
  localparam CHK_W = `CHV_OSD_CHK_W;
  localparam C_W = `CHV_OSD_C_W;
  localparam BINS = `CHV_OSD_BINS;
  localparam HIST_W = `CHV_OSD_HIST_W;
  localparam REL_W = `CHV_OSD_REL_W;
  localparam LANES = `CHV_OSD_SOFT_PER_WORD;
  localparam EDGES = `CHV_OSD_FIELDS_PER_WORD;
  localparam LIMIT_W = `CHV_OSD_LIMIT_W;
  localparam SOFT_WORD_W = `CHV_OSD_SOFT_WORD_W;
  localparam HARD_WORD_W = `CHV_OSD_HARD_WORD_W;
  localparam SYND_WORDS = `CHV_OSD_SYND_WORDS;
  localparam LANE_W = 3;
  localparam SAT_W = C_W + 1;
  localparam GROUP_W = 4;
  localparam [GROUP_W-1:0] GROUP_LAST = 4'd15;

  // select states
  localparam SEL_W = 3;
  localparam [SEL_W-1:0] SEL_IDLE = 3'd0;
  localparam [SEL_W-1:0] SEL_WALK = 3'd1;
  localparam [SEL_W-1:0] SEL_PREFIX = 3'd2;
  localparam [SEL_W-1:0] SEL_PASS = 3'd3;
  localparam [SEL_W-1:0] SEL_HOLD = 3'd4;

  reg [SEL_W-1:0] state_reg;
  reg [SEL_W-1:0] state_next;
  reg live_reg;

  integer lane;
  integer other;
  integer field;
  integer bin;
  integer entry;
  integer check;

  // job control
  wire take = (state_reg == SEL_IDLE) && clear_done && job_ready;
  wire walk_done;
  wire prefix_done;
  wire pass_done;

  assign job_take = take;
  assign reject_start = take && job_rejected;
  assign core_abort = abort_req && (live_reg || (take && !job_rejected));
  assign core_busy = (state_reg != SEL_IDLE);

  always @* begin
    state_next = state_reg;
    case (state_reg)
      SEL_IDLE: begin
        if (take) begin
          state_next = (job_rejected || core_abort) ? SEL_HOLD : SEL_WALK;
        end
      end
      SEL_WALK: begin
        if (core_abort) begin
          state_next = SEL_HOLD;
        end else if (walk_done) begin
          state_next = SEL_PREFIX;
        end
      end
      SEL_PREFIX: begin
        if (core_abort) begin
          state_next = SEL_HOLD;
        end else if (prefix_done) begin
          state_next = SEL_PASS;
        end
      end
      SEL_PASS: begin
        if (core_abort || pass_done) begin
          state_next = SEL_HOLD;
        end
      end
      default: begin
        if (result_done) begin
          state_next = SEL_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= SEL_IDLE;
      live_reg  <= 1'b0;
    end else begin
      state_reg <= state_next;
      live_reg  <= (live_reg || (take && !job_rejected)) && !header_load && !result_done;
    end
  end

  wire in_walk = (state_reg == SEL_WALK) && !core_abort;
  wire walk_flush = take || core_abort;

  // scan of the hard decisions
  wire [N_W-1:0] code_n_less = code_n - 1'b1;
  wire [HARD_WORD_W-1:0] scan_last = code_n_less[N_W-2:6];

  reg [HARD_WORD_W-1:0] scan_addr_reg;
  reg scan_issued_reg;
  reg hold_valid_reg;
  reg [HARD_WORD_W-1:0] hold_word_reg;
  reg bits_valid_reg;
  reg [HARD_WORD_W-1:0] bits_word_reg;
  reg [63:0] bits_reg;

  reg [1:0] index_count_reg;
  wire index_pop;

  // lowest set bit
  reg [5:0] lowest;

  always @* begin
    lowest = 6'd0;
    for (lane = 63; lane >= 0; lane = lane - 1) begin
      if (bits_reg[lane]) begin
        lowest = lane[5:0];
      end
    end
  end

  // a held word always has a set bit, and a flag tells whether more than one is left, to keep
  // the bit search off the path to the read enable
  function [1:0] ones_upto3;
    input [63:0] bits;
    reg [127:0] count;
    reg [2:0] sum;
    integer step;
    integer slot;
    begin
      for (slot = 0; slot < 64; slot = slot + 1) begin
        count[2*slot+:2] = {1'b0, bits[slot]};
      end
      for (step = 32; step >= 1; step = step / 2) begin
        for (slot = 0; slot < step; slot = slot + 1) begin
          sum = {1'b0, count[4*slot+:2]} + {1'b0, count[4*slot+2+:2]};
          count[2*slot+:2] = (sum > 3'd3) ? 2'd3 : sum[1:0];
        end
      end
      ones_upto3 = count[1:0];
    end
  endfunction

  reg bits_multi_reg;
  wire [63:0] bits_rest = bits_reg & (bits_reg - 64'd1);
  wire index_push = in_walk && bits_valid_reg && (index_count_reg != 2'd2 || index_pop);
  wire bits_free = !bits_valid_reg || (index_push && !bits_multi_reg);

  // zero words are passed over on arrival and only words with set bits wait for the index stage
  wire hold_zero = !(|hard_rd_data);
  wire hold_take = in_walk && hold_valid_reg && (hold_zero || bits_free);
  wire hold_load = hold_take && !hold_zero;
  wire scan_issue = in_walk && !scan_issued_reg && (!hold_valid_reg || hold_take);
  wire scan_done = scan_issued_reg && !hold_valid_reg && !bits_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || walk_flush) begin
      scan_addr_reg   <= {HARD_WORD_W{1'b0}};
      scan_issued_reg <= 1'b0;
      hold_valid_reg  <= 1'b0;
      hold_word_reg   <= {HARD_WORD_W{1'b0}};
      bits_valid_reg  <= 1'b0;
      bits_word_reg   <= {HARD_WORD_W{1'b0}};
    end else begin
      if (scan_issue) begin
        scan_addr_reg   <= scan_addr_reg + 1'b1;
        scan_issued_reg <= (scan_addr_reg == scan_last);
        hold_word_reg   <= scan_addr_reg;
      end
      hold_valid_reg <= scan_issue || (hold_valid_reg && !hold_take);
      if (hold_load) begin
        bits_valid_reg <= 1'b1;
        bits_word_reg  <= hold_word_reg;
      end else if (bits_free) begin
        bits_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (hold_load) begin
      bits_reg       <= hard_rd_data;
      bits_multi_reg <= (ones_upto3(hard_rd_data) >= 2'd2);
    end else if (index_push) begin
      bits_reg       <= bits_rest;
      bits_multi_reg <= (ones_upto3(bits_reg) == 2'd3);
    end
  end

  assign sel_hard_rd_en   = scan_issue;
  assign sel_hard_rd_word = scan_addr_reg;

  // index fifo
  reg [VAR_W-1:0] index_fifo_reg[0:1];
  reg index_rd_reg;
  reg index_wr_reg;

  always @(posedge clk) begin
    if (!rst_n || walk_flush) begin
      index_count_reg <= 2'd0;
      index_rd_reg    <= 1'b0;
      index_wr_reg    <= 1'b0;
    end else begin
      index_count_reg <= index_count_reg + {1'b0, index_push} - {1'b0, index_pop};
      if (index_push) begin
        index_wr_reg <= !index_wr_reg;
      end
      if (index_pop) begin
        index_rd_reg <= !index_rd_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (index_push) begin
      index_fifo_reg[index_wr_reg] <= {bits_word_reg, lowest};
    end
  end

  // column walk
  wire index_valid = (index_count_reg != 2'd0);
  wire walk_idle;
  wire [EDGES-1:0] tog_valid;
  wire [EDGES*CHK_W-1:0] tog_check;

  chv_osd_walk u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (in_walk),
      .flush       (walk_flush),
      .col_valid   (index_valid),
      .col_pop     (index_pop),
      .ptr_rd_start(ptr_rd_start),
      .ptr_rd_end  (ptr_rd_end),
      .chk_rd_en   (sel_chk_rd_en),
      .chk_rd_word (sel_chk_rd_word),
      .chk_rd_data (chk_rd_data),
      .tog_valid   (tog_valid),
      .tog_check   (tog_check),
      .idle        (walk_idle)
  );

  assign sel_ptr_rd_en  = index_pop;
  assign sel_ptr_rd_col = index_fifo_reg[index_rd_reg];

  wire unused_bits = ^{code_n_less[N_W-1], code_n_less[5:0]};

  assign walk_done = scan_done && !index_valid && walk_idle;

  // residual, toggled from one-hot decodes of up to four checks
  reg [M_MAX-1:0] residual_reg;
  reg [M_MAX-1:0] toggle;
  reg [SYND_WORDS-1:0] res_group_reg;
  reg [EDGES*SYND_WORDS-1:0] toggle_high;
  reg [EDGES*64-1:0] toggle_low;
  reg [CHK_W-1:0] toggle_check;

  // the walk and the final check never toggle in the same cycle
  always @* begin
    for (field = 0; field < EDGES; field = field + 1) begin
      toggle_check = tog_valid[field] ? tog_check[field*CHK_W+:CHK_W] :
          res_toggle_check[field*CHK_W+:CHK_W];
      toggle_high[field*SYND_WORDS+:SYND_WORDS] =
          (tog_valid[field] || res_toggle_valid[field]) ?
          ({{(SYND_WORDS - 1) {1'b0}}, 1'b1} << toggle_check[CHK_W-1:6]) : {SYND_WORDS{1'b0}};
      toggle_low[field*64+:64] = {63'd0, 1'b1} << toggle_check[5:0];
    end
    for (check = 0; check < M_MAX; check = check + 1) begin
      toggle[check] = 1'b0;
      for (field = 0; field < EDGES; field = field + 1) begin
        toggle[check] = toggle[check] ||
            (toggle_high[field*SYND_WORDS+check/64] && toggle_low[field*64+check%64]);
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      residual_reg <= job_synd;
    end else begin
      residual_reg <= residual_reg ^ toggle;
    end
  end

  always @(posedge clk) begin
    for (check = 0; check < SYND_WORDS; check = check + 1) begin
      res_group_reg[check] <= |residual_reg[check*64+:64];
    end
  end

  assign residual = residual_reg;
  assign residual_zero = !(|res_group_reg);

  // histogram prefix, eight bins a cycle
  function [SAT_W-1:0] sat_add;
    input [SAT_W-1:0] a;
    input [SAT_W-1:0] b;
    reg [SAT_W:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      sat_add = (sum > C_MAX) ? C_MAX[SAT_W-1:0] : sum[SAT_W-1:0];
    end
  endfunction

  reg prefix_run_reg;
  reg [GROUP_W-1:0] prefix_group_reg;
  reg group_valid_reg;
  reg [GROUP_W-1:0] group_index_reg;
  reg [LANES*SAT_W-1:0] group_count_reg;
  reg [LANES*HIST_W-1:0] group_elig_reg;
  reg local_valid_reg;
  reg [GROUP_W-1:0] local_index_reg;
  reg [LANES*SAT_W-1:0] local_excl_reg;
  reg [SAT_W-1:0] local_total_reg;
  reg [HIST_W-1:0] local_elig_reg;
  reg [SAT_W-1:0] running_reg;
  reg [HIST_W-1:0] eligible_reg;
  reg [C_W-1:0] list_count_reg;
  reg [BINS*SAT_W-1:0] offset_reg;

  wire prefix_start = (state_reg == SEL_WALK) && walk_done && !core_abort;
  wire in_prefix = (state_reg == SEL_PREFIX) && !core_abort;

  reg [LANES*SAT_W-1:0] group_count;
  reg [LANES*HIST_W-1:0] group_elig;
  reg [HIST_W-1:0] bin_value;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      bin = prefix_group_reg * LANES + lane;
      bin_value = job_hist[bin*HIST_W+:HIST_W];
      group_count[lane*SAT_W+:SAT_W] = (bin_value > C_MAX) ? C_MAX[SAT_W-1:0] : bin_value[SAT_W-1:0];
      group_elig[lane*HIST_W+:HIST_W] = (bin <= job_threshold) ? bin_value : {HIST_W{1'b0}};
    end
  end

  // exclusive prefix of the group, three doubling levels
  reg [LANES*SAT_W-1:0] scan_level[0:3];
  reg [HIST_W-1:0] elig_sum;

  always @* begin
    scan_level[0] = group_count_reg;
    for (other = 1; other <= 3; other = other + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (lane >= (1 << (other - 1))) begin
          scan_level[other][lane*SAT_W+:SAT_W] = sat_add(
            scan_level[other-1][lane*SAT_W+:SAT_W],
            scan_level[other-1][(lane-(1<<(other-1)))*SAT_W+:SAT_W]
          );
        end else begin
          scan_level[other][lane*SAT_W+:SAT_W] = scan_level[other-1][lane*SAT_W+:SAT_W];
        end
      end
    end
    elig_sum = {HIST_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      elig_sum = elig_sum + group_elig_reg[lane*HIST_W+:HIST_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || take || core_abort) begin
      prefix_run_reg   <= 1'b0;
      prefix_group_reg <= {GROUP_W{1'b0}};
      group_valid_reg  <= 1'b0;
      local_valid_reg  <= 1'b0;
    end else begin
      if (prefix_start) begin
        prefix_run_reg   <= 1'b1;
        prefix_group_reg <= {GROUP_W{1'b0}};
      end else if (prefix_run_reg) begin
        prefix_group_reg <= prefix_group_reg + 1'b1;
        prefix_run_reg   <= (prefix_group_reg != GROUP_LAST);
      end
      group_valid_reg <= prefix_run_reg;
      local_valid_reg <= group_valid_reg;
    end
  end

  always @(posedge clk) begin
    group_index_reg <= prefix_group_reg;
    group_count_reg <= group_count;
    group_elig_reg  <= group_elig;
    local_index_reg <= group_index_reg;
    local_excl_reg  <= {scan_level[3][(LANES-1)*SAT_W-1:0], {SAT_W{1'b0}}};
    local_total_reg <= scan_level[3][(LANES-1)*SAT_W+:SAT_W];
    local_elig_reg  <= elig_sum;
  end

  assign prefix_done = in_prefix && local_valid_reg && (local_index_reg == GROUP_LAST);

  wire [HIST_W-1:0] eligible_final = eligible_reg + local_elig_reg;

  always @(posedge clk) begin
    if (!rst_n || take) begin
      running_reg    <= {SAT_W{1'b0}};
      eligible_reg   <= {HIST_W{1'b0}};
      list_count_reg <= {C_W{1'b0}};
    end else if (in_prefix && local_valid_reg) begin
      running_reg  <= sat_add(running_reg, local_total_reg);
      eligible_reg <= eligible_final;
      if (prefix_done) begin
        list_count_reg <= (eligible_final < {{(HIST_W - LIMIT_W) {1'b0}}, job_col_limit}) ? eligible_final[C_W-1:0] :
            job_col_limit[C_W-1:0];
      end
    end
  end

  // counting-sort pass
  wire [SOFT_WORD_W-1:0] pass_last = code_n_less[N_W-2:3];
  reg pass_run_reg;
  reg [SOFT_WORD_W-1:0] pass_word_reg;
  reg soft_wait_reg;
  reg [SOFT_WORD_W-1:0] soft_word_reg;
  reg lanes_valid_reg;
  reg [SOFT_WORD_W-1:0] lanes_word_reg;
  reg [LANES-1:0] lane_ok_reg;
  reg [LANES*REL_W-1:0] lane_rel_reg;
  reg [LANES*LANE_W-1:0] lane_rank_reg;
  reg place_valid_reg;
  reg [SOFT_WORD_W-1:0] place_word_reg;
  reg [LANES-1:0] place_ok_reg;
  reg [LANES*REL_W-1:0] place_rel_reg;
  reg [LANES*C_W-1:0] place_pos_reg;
  reg build_start_reg;

  wire pass_start = prefix_done;
  wire in_pass = (state_reg == SEL_PASS) && !core_abort;
  wire pass_issue = in_pass && pass_run_reg;

  always @(posedge clk) begin
    if (!rst_n || take || core_abort) begin
      pass_run_reg    <= 1'b0;
      pass_word_reg   <= {SOFT_WORD_W{1'b0}};
      soft_wait_reg   <= 1'b0;
      lanes_valid_reg <= 1'b0;
      place_valid_reg <= 1'b0;
      build_start_reg <= 1'b0;
    end else begin
      if (pass_start) begin
        pass_run_reg  <= 1'b1;
        pass_word_reg <= {SOFT_WORD_W{1'b0}};
      end else if (pass_issue) begin
        pass_word_reg <= pass_word_reg + 1'b1;
        pass_run_reg  <= (pass_word_reg != pass_last);
      end
      soft_wait_reg   <= pass_issue;
      lanes_valid_reg <= soft_wait_reg;
      place_valid_reg <= lanes_valid_reg;
      build_start_reg <= place_valid_reg && (place_word_reg == pass_last);
    end
  end

  assign soft_rd_en = pass_issue;
  assign soft_rd_word = pass_word_reg;
  assign pass_done = build_start_reg;
  assign build_start = build_start_reg && (state_reg == SEL_PASS) && !core_abort;

  // lanes of a soft word
  wire [N_W-1:0] pass_base = {1'b0, soft_word_reg, 3'b000};
  reg [LANES-1:0] lane_ok;
  reg [LANES*REL_W-1:0] lane_rel;
  reg [LANES*LANE_W-1:0] lane_rank;
  reg [7:0] soft_value;
  reg [N_W-1:0] lane_var;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      soft_value = soft_rd_data[lane*8+:8];
      if (soft_value == 8'h80) begin
        lane_rel[lane*REL_W+:REL_W] = `CHV_OSD_REL_MAX;
      end else if (soft_value[7]) begin
        lane_rel[lane*REL_W+:REL_W] = ~soft_value[REL_W-1:0] + 1'b1;
      end else begin
        lane_rel[lane*REL_W+:REL_W] = soft_value[REL_W-1:0];
      end
      lane_var = pass_base + lane[N_W-1:0];
      lane_ok[lane] = (lane_var < code_n) && (lane_rel[lane*REL_W+:REL_W] <= job_threshold);
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_rank[lane*LANE_W+:LANE_W] = {LANE_W{1'b0}};
      for (other = 0; other < lane; other = other + 1) begin
        if (lane_ok[other] && lane_rel[other*REL_W+:REL_W] == lane_rel[lane*REL_W+:REL_W]) begin
          lane_rank[lane*LANE_W+:LANE_W] = lane_rank[lane*LANE_W+:LANE_W] + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    soft_word_reg  <= pass_word_reg;
    lanes_word_reg <= soft_word_reg;
    lane_ok_reg    <= lane_ok;
    lane_rel_reg   <= lane_rel;
    lane_rank_reg  <= lane_rank;
  end

  // positions from the bin offsets
  reg [LANES*C_W-1:0] place_pos;
  reg [BINS*SAT_W-1:0] offset_step;
  reg [SAT_W-1:0] lane_offset;
  reg [SAT_W-1:0] bin_lanes;
  reg [SAT_W:0] place_sum;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_offset = offset_reg[lane_rel_reg[lane*REL_W+:REL_W]*SAT_W+:SAT_W];
      place_sum = {1'b0, lane_offset} + {{(SAT_W - LANE_W + 1) {1'b0}}, lane_rank_reg[lane*LANE_W+:LANE_W]};
      place_pos[lane*C_W+:C_W] = (place_sum >= C_MAX) ? C_MAX[C_W-1:0] : place_sum[C_W-1:0];
    end
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      bin_lanes = {SAT_W{1'b0}};
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (lane_ok_reg[lane] && lane_rel_reg[lane*REL_W+:REL_W] == bin[REL_W-1:0]) begin
          bin_lanes = bin_lanes + 1'b1;
        end
      end
      offset_step[bin*SAT_W+:SAT_W] = sat_add(offset_reg[bin*SAT_W+:SAT_W], bin_lanes);
    end
  end

  always @(posedge clk) begin
    if (in_prefix && local_valid_reg) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        offset_reg[(local_index_reg*LANES+lane)*SAT_W+:SAT_W] <=
            sat_add(running_reg, local_excl_reg[lane*SAT_W+:SAT_W]);
      end
    end else if (in_pass && lanes_valid_reg) begin
      offset_reg <= offset_step;
    end
  end

  always @(posedge clk) begin
    place_word_reg <= lanes_word_reg;
    place_ok_reg   <= lane_ok_reg;
    place_rel_reg  <= lane_rel_reg;
    place_pos_reg  <= place_pos;
  end

  // list
  reg [VAR_W-1:0] list_var_reg[0:C_MAX-1];
  reg [REL_W-1:0] list_rel_reg[0:C_MAX-1];
  wire [VAR_W-1:0] place_base = {place_word_reg, 3'b000};

  always @(posedge clk) begin
    for (entry = 0; entry < C_MAX; entry = entry + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (in_pass && place_valid_reg && place_ok_reg[lane] &&
            place_pos_reg[lane*C_W+:C_W] == entry[C_W-1:0] &&
            place_pos_reg[lane*C_W+:C_W] < list_count_reg) begin
          list_var_reg[entry] <= place_base + lane[VAR_W-1:0];
          list_rel_reg[entry] <= place_rel_reg[lane*REL_W+:REL_W];
        end
      end
    end
  end

  assign list_a_var = list_var_reg[list_a_index];
  assign list_a_rel = list_rel_reg[list_a_index];
  assign list_b_rel = list_rel_reg[list_b_index];
  assign list_c_var = list_var_reg[list_c_index];
  assign list_count = list_count_reg;
  assign eligible_count = eligible_reg;

endmodule
