`include "chv_defs.vh"

module chv_vnu #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    clk,
    rst_n,
    job_window,
    pipe_adv_front,
    pipe_adv_back,
    rd_stall,
    de_valid,
    de_lane_var,
    de_lane_valid,
    de_lane_first,
    de_lane_last,
    de_lane_desc,
    rd_valid,
    rd_parity,
    rd_r_old,
    rd_restore,
    rd_snap_post,
    rd_force_en,
    force_var,
    force_prior,
    sc_valid,
    sc_q,
    wb_valid,
    wb_parity,
    wb_r_new,
    wb_post_old,
    pa_valid,
    pa_hd_new,
    pa_prev_hd,
    pa_late,
    os_valid,
    os_check_unsat,
    os_offer,
    os_offer_var,
    os_offer_count,
    prior_rd_data,
    init_wr_en,
    init_wr_row,
    copy_last,
    copy_best_post,
    copy_best_last,
    corr_word_addr,
    corr_word
);

  `include "chv_params.vh"

  localparam PRIOR_W = `CHV_PRIOR_W;
  localparam MSG_W = `CHV_MSG_W;
  localparam POST_W = `CHV_POST_W;
  localparam Q_W = `CHV_Q_W;
  localparam SUM_W = Q_W + 1;
  localparam HIST_W = `CHV_HIST;
  localparam COUNT_W = `CHV_COUNT_W;
  localparam WINDOW_W = 4;
  localparam WORD_W = 64;
  localparam GROUP = WORD_W / LANES;
  localparam ROW_BITS = VAR_W - BANK_W;
  localparam LANE_W = BANK_W;
  localparam FIND_W = 1 + BROW_W + LANE_W;
  localparam FLAG_W = 3 + DESC_W;
  localparam OFFER_W = 1 + COUNT_W;

  localparam signed [SUM_W-1:0] SUM_POST_MAX = `CHV_POST_MAX;
  localparam signed [SUM_W-1:0] SUM_POST_MIN = -`CHV_POST_MAX;
  localparam signed [Q_W-1:0] Q_FORCE_STEP = `CHV_MSG_MAX;
  localparam [PRIOR_W-1:0] PRIOR_LOW = {1'b1, {(PRIOR_W - 1) {1'b0}}};
  localparam [PRIOR_W-1:0] PRIOR_MIN = {1'b1, {(PRIOR_W - 2) {1'b0}}, 1'b1};
  localparam [LANES-1:0] LANE_ONE = {{(LANES - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire [WINDOW_W-1:0] job_window;
  input wire pipe_adv_front;
  input wire pipe_adv_back;
  output wire rd_stall;
  input wire de_valid;
  input wire [LANES*VAR_W-1:0] de_lane_var;
  input wire [LANES-1:0] de_lane_valid;
  input wire [LANES-1:0] de_lane_first;
  input wire [LANES-1:0] de_lane_last;
  input wire [LANES*DESC_W-1:0] de_lane_desc;
  input wire rd_valid;
  input wire rd_parity;
  input wire [LANES*MSG_W-1:0] rd_r_old;
  input wire rd_restore;
  input wire [LANES*POST_W-1:0] rd_snap_post;
  input wire rd_force_en;
  input wire [VAR_W-1:0] force_var;
  input wire [PRIOR_W-1:0] force_prior;
  input wire sc_valid;
  output wire [LANES*Q_W-1:0] sc_q;
  input wire wb_valid;
  input wire wb_parity;
  input wire [LANES*MSG_W-1:0] wb_r_new;
  output wire [LANES*POST_W-1:0] wb_post_old;
  input wire pa_valid;
  output wire [LANES-1:0] pa_hd_new;
  output wire [LANES-1:0] pa_prev_hd;
  output wire [LANES-1:0] pa_late;
  input wire os_valid;
  input wire [CPW-1:0] os_check_unsat;
  output wire [LANES-1:0] os_offer;
  output wire [LANES*VAR_W-1:0] os_offer_var;
  output wire [LANES*COUNT_W-1:0] os_offer_count;
  input wire [LANES*PRIOR_W-1:0] prior_rd_data;
  input wire init_wr_en;
  input wire [BROW_W-1:0] init_wr_row;
  input wire copy_last;
  input wire copy_best_post;
  input wire copy_best_last;
  input wire [CORR_WORD_W-1:0] corr_word_addr;
  output wire [WORD_W-1:0] corr_word;

  // stage controls
  wire rd_load;
  wire sc_load;
  wire wb_load;
  wire pa_load;
  wire rd_advance;
  wire wb_write;
  wire os_write;
  wire os_shift;

  assign rd_load = pipe_adv_front & de_valid;
  assign sc_load = pipe_adv_front & rd_valid;
  assign wb_load = pipe_adv_back & sc_valid;
  assign pa_load = pipe_adv_back & wb_valid;
  assign rd_advance = pipe_adv_front & rd_valid & ~rd_parity;
  assign wb_write = pipe_adv_back & wb_valid & ~wb_parity;

  // RD stage registers
  reg  [     LANES*VAR_W-1:0] rd_lane_var_reg;
  reg  [           LANES-1:0] rd_lane_active_reg;
  reg  [           LANES-1:0] rd_lane_first_reg;
  reg  [           LANES-1:0] rd_lane_last_reg;
  reg  [    LANES*DESC_W-1:0] rd_lane_desc_reg;
  reg  [           LANES-1:0] rd_bank_active_reg;
  reg  [           LANES-1:0] rd_bank_first_reg;
  reg  [    LANES*BROW_W-1:0] rd_bank_row_reg;
  reg  [    LANES*LANE_W-1:0] rd_bank_lane_reg;
  reg  [           LANES-1:0] rd_forward_hit_reg;
  reg  [    LANES*LANE_W-1:0] rd_forward_lane_reg;

  // SC stage registers
  reg  [    LANES*POST_W-1:0] sc_post_old_reg;
  reg  [       LANES*Q_W-1:0] sc_q_reg;
  reg  [           LANES-1:0] sc_hd_old_reg;
  reg  [           LANES-1:0] sc_prev_hd_reg;
  reg  [     LANES*VAR_W-1:0] sc_lane_var_reg;
  reg  [           LANES-1:0] sc_lane_active_reg;
  reg  [           LANES-1:0] sc_lane_first_reg;
  reg  [           LANES-1:0] sc_lane_last_reg;
  reg  [    LANES*DESC_W-1:0] sc_lane_desc_reg;
  reg  [           LANES-1:0] sc_bank_active_reg;
  reg  [    LANES*BROW_W-1:0] sc_bank_row_reg;
  reg  [    LANES*LANE_W-1:0] sc_bank_lane_reg;

  // WB stage registers
  reg  [       LANES*Q_W-1:0] wb_q_reg;
  reg  [    LANES*POST_W-1:0] wb_post_old_reg;
  reg  [           LANES-1:0] wb_hd_old_reg;
  reg  [           LANES-1:0] wb_prev_hd_reg;
  reg  [     LANES*VAR_W-1:0] wb_lane_var_reg;
  reg  [           LANES-1:0] wb_lane_active_reg;
  reg  [           LANES-1:0] wb_lane_first_reg;
  reg  [           LANES-1:0] wb_lane_last_reg;
  reg  [    LANES*DESC_W-1:0] wb_lane_desc_reg;
  reg  [           LANES-1:0] wb_bank_active_reg;
  reg  [    LANES*BROW_W-1:0] wb_bank_row_reg;
  reg  [    LANES*LANE_W-1:0] wb_bank_lane_reg;

  // PA stage registers
  reg                         pa_parity_reg;
  reg  [           LANES-1:0] pa_hd_new_reg;
  reg  [           LANES-1:0] pa_prev_hd_reg;
  reg  [           LANES-1:0] pa_late_reg;
  reg  [     LANES*VAR_W-1:0] pa_lane_var_reg;
  reg  [           LANES-1:0] pa_lane_active_reg;
  reg  [           LANES-1:0] pa_lane_first_reg;
  reg  [           LANES-1:0] pa_lane_last_reg;
  reg  [    LANES*DESC_W-1:0] pa_lane_desc_reg;
  reg  [           LANES-1:0] pa_bank_active_reg;
  reg  [    LANES*BROW_W-1:0] pa_bank_row_reg;

  // OS stage registers
  reg                         os_parity_reg;
  reg  [     LANES*VAR_W-1:0] os_lane_var_reg;
  reg  [           LANES-1:0] os_lane_active_reg;
  reg  [           LANES-1:0] os_lane_last_reg;
  reg  [           LANES-1:0] os_bank_active_reg;
  reg  [    LANES*BROW_W-1:0] os_bank_row_reg;
  reg  [    LANES*FLAG_W-1:0] os_bank_flags_reg;

  // lane and bank selects of each stage
  wire [     LANES*LANES-1:0] de_lane_sel;
  wire [     LANES*LANES-1:0] de_bank_sel;
  wire [     LANES*LANES-1:0] rd_lane_sel;
  wire [     LANES*LANES-1:0] rd_next_sel;
  wire [     LANES*LANES-1:0] rd_forward_sel;
  wire [     LANES*LANES-1:0] wb_lane_sel;
  wire [     LANES*LANES-1:0] wb_bank_sel;
  wire [     LANES*LANES-1:0] pa_lane_sel;
  wire [     LANES*LANES-1:0] pa_bank_sel;
  wire [     LANES*LANES-1:0] os_lane_sel;

  // crossbar data
  wire [  LANES*ROW_BITS-1:0] de_lane_row;
  wire [    LANES*BROW_W-1:0] de_bank_row;
  wire [           LANES-1:0] de_bank_active;
  wire [           LANES-1:0] de_bank_first;
  wire [    LANES*LANE_W-1:0] de_bank_lane;
  wire [LANES*(POST_W+1)-1:0] rd_bank_data;
  wire [LANES*(POST_W+1)-1:0] rd_lane_data;
  wire [LANES*(POST_W+1)-1:0] wb_lane_data;
  wire [LANES*(POST_W+1)-1:0] wb_bank_data;
  wire [LANES*(POST_W+1)-1:0] rd_forward_data;
  wire [    LANES*FLAG_W-1:0] pa_lane_flags;
  wire [    LANES*FLAG_W-1:0] pa_bank_flags;
  wire [   LANES*OFFER_W-1:0] os_bank_offer;
  wire [   LANES*OFFER_W-1:0] os_lane_offer;

  // per-lane results
  wire [    LANES*POST_W-1:0] rd_post_base;
  wire [       LANES*Q_W-1:0] rd_q;
  wire [           LANES-1:0] rd_hd_old;
  wire [           LANES-1:0] rd_prev_hd;
  wire [           LANES-1:0] wb_hd_new;
  wire [           LANES-1:0] wb_late;

  // same-row forward
  wire [    LANES*FIND_W-1:0] wb_next_bank;
  wire [    LANES*FIND_W-1:0] rd_next_found;
  wire                        wb_forward;

  // per-bank signals
  wire [           LANES-1:0] rd_bank_pending;
  wire [           LANES-1:0] rd_bank_bypass;
  wire [           LANES-1:0] rd_bank_hazard;
  wire [           LANES-1:0] rd_bank_restored;
  wire [     LANES*GROUP-1:0] bank_corr;
  wire [          HIST_W-1:0] window_mask;
  wire [         PRIOR_W-1:0] force_prior_limited;
  wire [             Q_W-1:0] force_up;
  wire [             Q_W-1:0] force_down;

  genvar lane;
  genvar bank;
  genvar index;

  // lane to bank decode
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane_sel
      assign de_lane_sel[lane*LANES+:LANES] = de_lane_valid[lane] ?
          (LANE_ONE << de_lane_var[lane*VAR_W+:BANK_W]) : {LANES{1'b0}};
      assign rd_lane_sel[lane*LANES+:LANES] = rd_lane_active_reg[lane] ?
          (LANE_ONE << rd_lane_var_reg[lane*VAR_W+:BANK_W]) : {LANES{1'b0}};
      assign wb_lane_sel[lane*LANES+:LANES] = wb_lane_active_reg[lane] ?
          (LANE_ONE << wb_lane_var_reg[lane*VAR_W+:BANK_W]) : {LANES{1'b0}};
      assign pa_lane_sel[lane*LANES+:LANES] = pa_lane_active_reg[lane] ?
          (LANE_ONE << pa_lane_var_reg[lane*VAR_W+:BANK_W]) : {LANES{1'b0}};
      assign os_lane_sel[lane*LANES+:LANES] = os_lane_active_reg[lane] ?
          (LANE_ONE << os_lane_var_reg[lane*VAR_W+:BANK_W]) : {LANES{1'b0}};
    end

    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank_sel
      for (index = 0; index < LANES; index = index + 1) begin : g_lane
        assign de_bank_sel[bank*LANES+index] = de_lane_sel[index*LANES+bank];
        assign wb_bank_sel[bank*LANES+index] = wb_lane_sel[index*LANES+bank];
        assign pa_bank_sel[bank*LANES+index] = pa_lane_sel[index*LANES+bank];
      end
      assign de_bank_active[bank] = |de_bank_sel[bank*LANES+:LANES];
    end
  endgenerate

  // DE: bank rows of the decoded row
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_de_lane
      assign de_lane_row[lane*ROW_BITS+:ROW_BITS] = de_lane_var[lane*VAR_W+BANK_W+:ROW_BITS];
    end
  endgenerate

  chv_vnu_xbar #(
      .PORTS(LANES),
      .WIDTH(BROW_W)
  ) u_de_xbar (
      .sel     (de_bank_sel),
      .data_in (de_lane_row),
      .data_out(de_bank_row)
  );

  chv_vnu_xbar #(
      .PORTS(LANES),
      .WIDTH(1)
  ) u_de_first_xbar (
      .sel     (de_bank_sel),
      .data_in (de_lane_first),
      .data_out(de_bank_first)
  );

  // lane of each bank, a row names each bank at most once
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_de_bank_lane
      reg     [LANE_W-1:0] source;
      integer              source_index;

      always @* begin
        source = {LANE_W{1'b0}};
        for (source_index = 0; source_index < LANES; source_index = source_index + 1) begin
          if (de_bank_sel[bank*LANES+source_index]) begin
            source = source | source_index[LANE_W-1:0];
          end
        end
      end

      assign de_bank_lane[bank*LANE_W+:LANE_W] = source;
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_load) begin
      rd_lane_var_reg    <= de_lane_var;
      rd_lane_active_reg <= de_lane_valid;
      rd_lane_first_reg  <= de_lane_first;
      rd_lane_last_reg   <= de_lane_last;
      rd_lane_desc_reg   <= de_lane_desc;
      rd_bank_active_reg <= de_bank_active;
      rd_bank_first_reg  <= de_bank_first;
      rd_bank_row_reg    <= de_bank_row;
      rd_bank_lane_reg   <= de_bank_lane;
    end
  end

  // Each RD lane finds the WB lane with its variable one cycle ahead, on the rows that RD and WB
  // will hold, so the posterior loop passes a single select. A stalled RD row meets the row that
  // WB takes from SC, and a hold keeps both rows.
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_forward_bank
      assign wb_next_bank[bank*FIND_W+:FIND_W] = wb_load ? {
        sc_bank_active_reg[bank],
        sc_bank_row_reg[bank*BROW_W+:BROW_W],
        sc_bank_lane_reg[bank*LANE_W+:LANE_W]
      } : {
        wb_bank_active_reg[bank],
        wb_bank_row_reg[bank*BROW_W+:BROW_W],
        wb_bank_lane_reg[bank*LANE_W+:LANE_W]
      };
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_forward
      wire [ VAR_W-1:0] var_next;
      wire              active_next;
      wire              found_active;
      wire [BROW_W-1:0] found_row;
      wire [LANE_W-1:0] found_lane;

      assign var_next = rd_load ? de_lane_var[lane*VAR_W+:VAR_W] :
          rd_lane_var_reg[lane*VAR_W+:VAR_W];
      assign active_next = rd_load ? de_lane_valid[lane] : rd_lane_active_reg[lane];
      assign rd_next_sel[lane*LANES+:LANES] = LANE_ONE << var_next[BANK_W-1:0];
      assign {found_active, found_row, found_lane} = rd_next_found[lane*FIND_W+:FIND_W];

      always @(posedge clk) begin
        rd_forward_hit_reg[lane] <= active_next & found_active &
            (found_row == var_next[VAR_W-1:BANK_W]);
        rd_forward_lane_reg[lane*LANE_W+:LANE_W] <= found_lane;
      end

      assign rd_forward_sel[lane*LANES+:LANES] = rd_forward_hit_reg[lane] ?
          (LANE_ONE << rd_forward_lane_reg[lane*LANE_W+:LANE_W]) : {LANES{1'b0}};
    end
  endgenerate

  chv_vnu_xbar #(
      .PORTS(LANES),
      .WIDTH(FIND_W)
  ) u_find_xbar (
      .sel     (rd_next_sel),
      .data_in (wb_next_bank),
      .data_out(rd_next_found)
  );

  // pipe_adv_back is left out of the forward to keep it off the posterior loop, which is safe
  // because RD never advances while WB is held
  assign wb_forward = wb_valid & ~wb_parity;

  // RD: posterior and h through the read crossbar or the forward
  assign rd_stall   = rd_valid & ~rd_parity & (|rd_bank_hazard);

  chv_vnu_xbar #(
      .PORTS(LANES),
      .WIDTH(POST_W + 1)
  ) u_rd_xbar (
      .sel     (rd_lane_sel),
      .data_in (rd_bank_data),
      .data_out(rd_lane_data)
  );

  chv_vnu_xbar #(
      .PORTS(LANES),
      .WIDTH(POST_W + 1)
  ) u_forward_xbar (
      .sel     (rd_forward_sel),
      .data_in (wb_lane_data),
      .data_out(rd_forward_data)
  );

  // forcing steps for a negative and for a non-negative base, prior -32 taken as -31
  assign force_prior_limited = (force_prior == PRIOR_LOW) ? PRIOR_MIN : force_prior;
  assign force_up = Q_FORCE_STEP - $signed(
      {{(Q_W - PRIOR_W) {force_prior_limited[PRIOR_W-1]}}, force_prior_limited}
  );
  assign force_down = -Q_FORCE_STEP - $signed(
      {{(Q_W - PRIOR_W) {force_prior_limited[PRIOR_W-1]}}, force_prior_limited}
  );

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_rd_lane
      wire                     first;
      wire                     restored;
      wire                     forced;
      wire                     forward;
      wire                     forward_post;
      wire                     forward_hd;
      wire        [POST_W-1:0] base;
      wire        [POST_W-1:0] post;
      wire        [ MSG_W-1:0] r_old;
      wire signed [   Q_W-1:0] r_wide;
      wire signed [   Q_W-1:0] r_up;
      wire signed [   Q_W-1:0] r_down;
      wire signed [   Q_W-1:0] q;

      assign first = rd_lane_active_reg[lane] & rd_lane_first_reg[lane];
      assign restored = rd_restore & first;
      assign forced = rd_force_en & first & (rd_lane_var_reg[lane*VAR_W+:VAR_W] == force_var);

      // restored lanes never take the forward, so it is the last select before the subtraction
      assign forward = wb_forward & rd_forward_hit_reg[lane];
      assign forward_post = forward & ~restored;
      assign forward_hd = forward & rd_forward_data[lane*(POST_W+1)+POST_W];
      assign base = restored ? rd_snap_post[lane*POST_W+:POST_W] :
          rd_lane_data[lane*(POST_W+1)+:POST_W];
      assign post = forward_post ? rd_forward_data[lane*(POST_W+1)+:POST_W] : base;
      assign rd_post_base[lane*POST_W+:POST_W] = post;

      // The forcing step has the opposite sign to the base and is at most 62, so the forced
      // posterior never saturates. The step is taken off r_old outside the posterior loop, which
      // then only gains a select on the base sign.
      assign r_old = rd_r_old[lane*MSG_W+:MSG_W];
      assign r_wide = $signed({{(Q_W - MSG_W) {r_old[MSG_W-1]}}, r_old});
      assign r_up = forced ? r_wide - $signed(force_up) : r_wide;
      assign r_down = forced ? r_wide - $signed(force_down) : r_wide;
      assign q = $signed({post[POST_W-1], post}) - (post[POST_W-1] ? r_up : r_down);

      assign rd_q[lane*Q_W+:Q_W] = q;
      assign rd_hd_old[lane] = post[POST_W-1];
      assign rd_prev_hd[lane] = forward_hd ? rd_forward_data[lane*(POST_W+1)+POST_W-1] :
          rd_lane_data[lane*(POST_W+1)+POST_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (sc_load) begin
      sc_post_old_reg    <= rd_post_base;
      sc_q_reg           <= rd_q;
      sc_hd_old_reg      <= rd_hd_old;
      sc_prev_hd_reg     <= rd_prev_hd;
      sc_lane_var_reg    <= rd_lane_var_reg;
      sc_lane_active_reg <= rd_lane_active_reg;
      sc_lane_first_reg  <= rd_lane_first_reg;
      sc_lane_last_reg   <= rd_lane_last_reg;
      sc_lane_desc_reg   <= rd_lane_desc_reg;
      sc_bank_active_reg <= rd_bank_active_reg;
      sc_bank_row_reg    <= rd_bank_row_reg;
      sc_bank_lane_reg   <= rd_bank_lane_reg;
    end
  end

  // Q leaves unsaturated, chv_cnu forms the message magnitude in SC to keep the clamp off the
  // posterior loop
  assign sc_q = sc_q_reg;

  always @(posedge clk) begin
    if (wb_load) begin
      wb_q_reg           <= sc_q_reg;
      wb_post_old_reg    <= sc_post_old_reg;
      wb_hd_old_reg      <= sc_hd_old_reg;
      wb_prev_hd_reg     <= sc_prev_hd_reg;
      wb_lane_var_reg    <= sc_lane_var_reg;
      wb_lane_active_reg <= sc_lane_active_reg;
      wb_lane_first_reg  <= sc_lane_first_reg;
      wb_lane_last_reg   <= sc_lane_last_reg;
      wb_lane_desc_reg   <= sc_lane_desc_reg;
      wb_bank_active_reg <= sc_bank_active_reg;
      wb_bank_row_reg    <= sc_bank_row_reg;
      wb_bank_lane_reg   <= sc_bank_lane_reg;
    end
  end

  assign wb_post_old = wb_post_old_reg;

  // WB: new posterior, hard decision and late flip
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_wb_lane
      wire        [   Q_W-1:0] q;
      wire        [ MSG_W-1:0] r_new;
      wire signed [ SUM_W-1:0] sum;
      wire        [POST_W-1:0] post;

      assign q = wb_q_reg[lane*Q_W+:Q_W];
      assign r_new = wb_r_new[lane*MSG_W+:MSG_W];
      assign sum = $signed({q[Q_W-1], q}) + $signed({{(SUM_W - MSG_W) {r_new[MSG_W-1]}}, r_new});
      assign post = (sum > SUM_POST_MAX) ? SUM_POST_MAX[POST_W-1:0] :
          (sum < SUM_POST_MIN) ? SUM_POST_MIN[POST_W-1:0] : sum[POST_W-1:0];

      assign wb_hd_new[lane] = post[POST_W-1];
      assign wb_late[lane] = wb_lane_active_reg[lane] & ~wb_lane_first_reg[lane] &
          (post[POST_W-1] ^ wb_hd_old_reg[lane]);
      assign wb_lane_data[lane*(POST_W+1)+:POST_W+1] = {wb_lane_last_reg[lane], post};
    end
  endgenerate

  chv_vnu_xbar #(
      .PORTS(LANES),
      .WIDTH(POST_W + 1)
  ) u_wb_xbar (
      .sel     (wb_bank_sel),
      .data_in (wb_lane_data),
      .data_out(wb_bank_data)
  );

  always @(posedge clk) begin
    if (pa_load) begin
      pa_parity_reg      <= wb_parity;
      pa_hd_new_reg      <= wb_hd_new;
      pa_prev_hd_reg     <= wb_prev_hd_reg;
      pa_late_reg        <= wb_late;
      pa_lane_var_reg    <= wb_lane_var_reg;
      pa_lane_active_reg <= wb_lane_active_reg;
      pa_lane_first_reg  <= wb_lane_first_reg;
      pa_lane_last_reg   <= wb_lane_last_reg;
      pa_lane_desc_reg   <= wb_lane_desc_reg;
      pa_bank_active_reg <= wb_bank_active_reg;
      pa_bank_row_reg    <= wb_bank_row_reg;
    end
  end

  assign pa_hd_new  = pa_hd_new_reg;
  assign pa_prev_hd = pa_prev_hd_reg;
  assign pa_late    = pa_late_reg;

  // PA: OS flags moved to the banks
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pa_lane
      assign pa_lane_flags[lane*FLAG_W+:FLAG_W] = {
        pa_lane_desc_reg[lane*DESC_W+:DESC_W],
        pa_hd_new_reg[lane] ^ pa_prev_hd_reg[lane],
        pa_lane_last_reg[lane],
        pa_lane_first_reg[lane]
      };
    end
  endgenerate

  chv_vnu_xbar #(
      .PORTS(LANES),
      .WIDTH(FLAG_W)
  ) u_pa_xbar (
      .sel     (pa_bank_sel),
      .data_in (pa_lane_flags),
      .data_out(pa_bank_flags)
  );

  always @(posedge clk) begin
    if (pa_valid) begin
      os_parity_reg      <= pa_parity_reg;
      os_lane_var_reg    <= pa_lane_var_reg;
      os_lane_active_reg <= pa_lane_active_reg;
      os_lane_last_reg   <= pa_lane_last_reg;
      os_bank_active_reg <= pa_bank_active_reg;
      os_bank_row_reg    <= pa_bank_row_reg;
      os_bank_flags_reg  <= pa_bank_flags;
    end
  end

  // OS: touch, history and offers
  // Parity-only rows update the touch bits and offer like sweep rows, but leave the history alone.
  assign os_write = os_valid;
  assign os_shift = os_valid & ~os_parity_reg;

  generate
    for (index = 0; index < HIST_W; index = index + 1) begin : g_window
      assign window_mask[index] = (job_window > index);
    end
  endgenerate

  chv_vnu_xbar #(
      .PORTS(LANES),
      .WIDTH(OFFER_W)
  ) u_os_xbar (
      .sel     (os_lane_sel),
      .data_in (os_bank_offer),
      .data_out(os_lane_offer)
  );

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_os_lane
      assign os_offer[lane] = os_write & os_lane_active_reg[lane] & os_lane_last_reg[lane] &
          os_lane_offer[lane*OFFER_W+COUNT_W];
      assign os_offer_count[lane*COUNT_W+:COUNT_W] = os_lane_offer[lane*OFFER_W+:COUNT_W];
    end
  endgenerate

  assign os_offer_var = os_lane_var_reg;

  // banks
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      wire    [ BROW_W-1:0] rd_row;
      wire    [ BROW_W-1:0] wb_row;
      wire    [ BROW_W-1:0] os_row;
      wire    [ POST_W-1:0] stored_post;
      wire                  stored_hd;
      wire    [ POST_W-1:0] wb_post;
      wire                  wb_last;
      wire                  wb_en;
      wire                  set_en;
      wire                  bypass;
      wire                  os_first;
      wire                  os_last;
      wire                  os_flip;
      wire    [ DESC_W-1:0] os_desc;
      wire                  os_unsat;
      wire                  touch;
      wire    [ HIST_W-1:0] history;
      wire                  touch_new;
      wire    [ HIST_W-1:0] history_new;
      wire    [ HIST_W-1:0] counted;
      reg     [COUNT_W-1:0] count;
      integer               count_index;

      assign rd_row = rd_bank_row_reg[bank*BROW_W+:BROW_W];
      assign wb_row = wb_bank_row_reg[bank*BROW_W+:BROW_W];
      assign os_row = os_bank_row_reg[bank*BROW_W+:BROW_W];
      assign wb_post = wb_bank_data[bank*(POST_W+1)+:POST_W];
      assign wb_last = wb_bank_data[bank*(POST_W+1)+POST_W];
      assign wb_en = wb_write & wb_bank_active_reg[bank];
      assign set_en = rd_advance & rd_bank_active_reg[bank];

      // the data comes through the lane forward, the bank match only clears the stall
      assign bypass = wb_forward & wb_bank_active_reg[bank] & (wb_row == rd_row);
      assign rd_bank_data[bank*(POST_W+1)+:POST_W+1] = {stored_hd, stored_post};
      assign rd_bank_bypass[bank] = bypass & pipe_adv_back;
      assign rd_bank_restored[bank] = rd_restore & rd_bank_first_reg[bank];
      assign rd_bank_hazard[bank] = rd_bank_active_reg[bank] & ~rd_bank_restored[bank] &
          rd_bank_pending[bank] & ~rd_bank_bypass[bank];

      // no os bypass: a row's touch and history writes land before the next row reaches os, and
      // pass rows, which do not stall, are still one row per cycle
      assign {os_desc, os_flip, os_last, os_first} = os_bank_flags_reg[bank*FLAG_W+:FLAG_W];
      assign os_unsat = os_check_unsat[os_desc];
      assign touch_new = (touch & ~os_first) | os_unsat;
      assign history_new = {history[HIST_W-2:0], os_flip};
      assign counted = history & window_mask;

      always @* begin
        count = {COUNT_W{1'b0}};
        for (count_index = 0; count_index < HIST_W; count_index = count_index + 1) begin
          count = count + {{(COUNT_W - 1) {1'b0}}, counted[count_index]};
        end
      end

      assign os_bank_offer[bank*OFFER_W+:OFFER_W] = {touch_new, count};

      chv_vnu_bank #(
          .ROWS  (BROWS),
          .ROW_W (BROW_W),
          .GROUP (GROUP),
          .WORD_W(CORR_WORD_W)
      ) u_bank (
          .clk           (clk),
          .rst_n         (rst_n),
          .init_en       (init_wr_en),
          .init_row      (init_wr_row),
          .init_prior    (prior_rd_data[bank*PRIOR_W+:PRIOR_W]),
          .rd_row        (rd_row),
          .rd_post       (stored_post),
          .rd_hd         (stored_hd),
          .rd_pending    (rd_bank_pending[bank]),
          .set_en        (set_en),
          .wb_en         (wb_en),
          .wb_row        (wb_row),
          .wb_post       (wb_post),
          .wb_last       (wb_last),
          .os_row        (os_row),
          .os_touch      (touch),
          .os_history    (history),
          .os_en         (os_write & os_bank_active_reg[bank]),
          .os_touch_new  (touch_new),
          .os_history_en (os_shift & os_last),
          .os_history_new(history_new),
          .copy_last     (copy_last),
          .copy_best_post(copy_best_post),
          .copy_best_last(copy_best_last),
          .corr_addr     (corr_word_addr),
          .corr_bits     (bank_corr[bank*GROUP+:GROUP])
      );

      for (index = 0; index < GROUP; index = index + 1) begin : g_corr
        assign corr_word[index*LANES+bank] = bank_corr[bank*GROUP+index];
      end
    end
  endgenerate

endmodule
