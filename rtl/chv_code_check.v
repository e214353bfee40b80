`include "chv_defs.vh"

module chv_code_check #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    input wire clk,
    input wire rst_n,

    // commit
    input  wire                  start,
    input  wire [          12:0] start_n,
    input  wire [          11:0] start_m,
    input  wire [           9:0] start_w,
    output wire                  busy,
    output wire                  finish,
    output wire                  finish_failed,
    output wire [`CHV_ERR_W-1:0] finish_err,
    output wire [           9:0] finish_row,
    output wire [           7:0] finish_index,

    // table row read, data one cycle after the read
    output wire                               row_rd_en,
    output wire [          $clog2(W_MAX)-1:0] row_rd_addr,
    input  wire [    LANES*$clog2(N_MAX)-1:0] row_var,
    input  wire [                  LANES-1:0] row_var_oor,
    input  wire [(LANES/4)*$clog2(M_MAX)-1:0] row_check,
    input  wire [                LANES/4-1:0] row_check_oor,
    input  wire [(LANES/4)*`CHV_WEIGHT_W-1:0] row_weight,
    input  wire [                LANES/4-1:0] row_desc_valid,
    input  wire                               row_layer_end,

    // occurrence flag write
    output wire                                 flag_wr_en,
    output wire                                 flag_wr_forward,
    output wire [            $clog2(W_MAX)-1:0] flag_wr_addr,
    output wire [                    LANES-1:0] flag_wr_occur,
    output wire [(LANES/4-1)*$clog2(LANES)-1:0] flag_wr_start,
    output wire [          $clog2(LANES+1)-1:0] flag_wr_slots
);

  `include "chv_params.vh"

  localparam SLOTS_W = $clog2(LANES + 1);
  localparam SUM_W = $clog2(CPW * ((1 << `CHV_WEIGHT_W) - 1) + 1);
  localparam EDGE_SUM_W = $clog2(W_MAX * LANES + 1);
  localparam DESC_SUM_W = $clog2(W_MAX * CPW + 1);
  localparam START_W = (CPW - 1) * BANK_W;
  localparam DESC_CNT_W = $clog2(CPW + 1);
  localparam WEIGHTS_W = CPW * `CHV_WEIGHT_W;

  localparam [2:0] PASS_IDLE = 3'd0;
  localparam [2:0] PASS_DIMS = 3'd1;
  localparam [2:0] PASS_FORWARD = 3'd2;
  localparam [2:0] PASS_FORWARD_DRAIN = 3'd3;
  localparam [2:0] PASS_BACKWARD = 3'd4;
  localparam [2:0] PASS_BACKWARD_DRAIN = 3'd5;

  integer                    d;
  integer                    i;
  integer                    j;
  integer                    b;
  integer                    step;

  // pass control
  reg     [             2:0] state_reg;
  reg     [            12:0] n_reg;
  reg     [            11:0] m_reg;
  reg     [             9:0] w_reg;
  reg     [       ROW_W-1:0] issue_row_reg;
  reg                        fault_reg;
  reg     [  `CHV_ERR_W-1:0] fault_err_reg;
  reg     [             9:0] fault_row_reg;
  reg     [             7:0] fault_index_reg;
  reg     [  EDGE_SUM_W-1:0] edges_reg;
  reg     [  DESC_SUM_W-1:0] checks_reg;

  // stage A, table row at the memory output, held while its descriptors are walked
  reg                        a_valid_reg;
  reg                        a_forward_reg;
  reg     [       ROW_W-1:0] a_row_reg;
  reg     [      DESC_W-1:0] a_desc_reg;
  reg                        a_repeat_reg;
  reg     [      DESC_W-1:0] a_repeat_index_reg;

  // stage L, registered table row, layout and checks without pass state
  reg                        l_valid_reg;
  reg                        l_forward_reg;
  reg     [       ROW_W-1:0] l_row_reg;
  reg     [ LANES*VAR_W-1:0] l_var_reg;
  reg     [       LANES-1:0] l_var_oor_reg;
  reg     [   CPW*CHK_W-1:0] l_check_reg;
  reg     [         CPW-1:0] l_check_oor_reg;
  reg     [   WEIGHTS_W-1:0] l_weight_reg;
  reg     [         CPW-1:0] l_desc_valid_reg;
  reg                        l_layer_end_reg;
  reg                        l_repeat_reg;
  reg     [      DESC_W-1:0] l_repeat_index_reg;

  // stage B, row layout results and bank crossbar
  reg                        b_valid_reg;
  reg                        b_forward_reg;
  reg     [       ROW_W-1:0] b_row_reg;
  reg     [ LANES*VAR_W-1:0] b_var_reg;
  reg     [       LANES-1:0] b_active_reg;
  reg                        b_layer_end_reg;
  reg                        b_repeat_reg;
  reg     [      DESC_W-1:0] b_repeat_index_reg;
  reg                        b_early_fault_reg;
  reg     [  `CHV_ERR_W-1:0] b_early_err_reg;
  reg     [             7:0] b_early_index_reg;
  reg                        b_late_fault_reg;
  reg     [  `CHV_ERR_W-1:0] b_late_err_reg;
  reg     [             7:0] b_late_index_reg;
  reg     [     START_W-1:0] b_start_reg;
  reg     [     SLOTS_W-1:0] b_slots_reg;
  reg     [  DESC_CNT_W-1:0] b_desc_count_reg;

  // stage S, row against the pass state
  reg                        s_valid_reg;
  reg                        s_forward_reg;
  reg     [       ROW_W-1:0] s_row_reg;
  reg     [       LANES-1:0] s_active_reg;
  reg     [LANES*BANK_W-1:0] s_slot_bank_reg;
  reg     [       LANES-1:0] s_bank_hit_reg;
  reg     [LANES*BROW_W-1:0] s_bank_row_reg;
  reg                        s_layer_end_reg;
  reg                        s_repeat_reg;
  reg     [      DESC_W-1:0] s_repeat_index_reg;
  reg                        s_early_fault_reg;
  reg     [  `CHV_ERR_W-1:0] s_early_err_reg;
  reg     [             7:0] s_early_index_reg;
  reg                        s_late_fault_reg;
  reg     [  `CHV_ERR_W-1:0] s_late_err_reg;
  reg     [             7:0] s_late_index_reg;
  reg     [     START_W-1:0] s_start_reg;
  reg     [     SLOTS_W-1:0] s_slots_reg;
  reg     [  DESC_CNT_W-1:0] s_desc_count_reg;

  // stage C, flag write
  reg                        c_valid_reg;
  reg                        c_forward_reg;
  reg     [       ROW_W-1:0] c_row_reg;
  reg     [       LANES-1:0] c_occur_reg;
  reg     [     START_W-1:0] c_start_reg;
  reg     [     SLOTS_W-1:0] c_slots_reg;

  // pass state, cleared at the start of each pass
  reg     [       N_MAX-1:0] var_seen_reg;
  reg     [       N_MAX-1:0] layer_seen_reg;
  reg     [       M_MAX-1:0] check_seen_reg;

  // dimension check
  wire                       dims_bad;

  assign dims_bad = (n_reg == 13'd0) || (n_reg > N_MAX) || (m_reg == 12'd0) || (m_reg > M_MAX) ||
      (w_reg == 10'd0) || (w_reg > W_MAX);

  // row layout
  reg [    CPW*SUM_W-1:0] prefix;
  reg [        SUM_W-1:0] total;
  reg [          CPW-1:0] weight_bad;
  reg [          CPW-1:0] overflow_bad;
  reg [          CPW-1:0] range_bad;
  reg [        LANES-1:0] active;
  reg [        LANES-1:0] var_bad;
  reg [        LANES-1:0] bank_bad;
  reg [      START_W-1:0] start_field;
  reg [   DESC_CNT_W-1:0] desc_count;
  reg [`CHV_WEIGHT_W-1:0] weight;
  reg                     gap;

  always @* begin
    prefix = {CPW * SUM_W{1'b0}};
    for (d = 0; d < CPW; d = d + 1) begin
      if (l_desc_valid_reg[d]) begin
        prefix[d*SUM_W+:SUM_W] = {
          {(SUM_W - `CHV_WEIGHT_W) {1'b0}}, l_weight_reg[d*`CHV_WEIGHT_W+:`CHV_WEIGHT_W]
        };
      end
    end

    // log-depth inclusive prefix sum, downward so each step reads the previous level
    for (step = 1; step < CPW; step = step * 2) begin
      for (d = CPW - 1; d >= step; d = d - 1) begin
        prefix[d*SUM_W+:SUM_W] = prefix[d*SUM_W+:SUM_W] + prefix[(d-step)*SUM_W+:SUM_W];
      end
    end
    total = prefix[(CPW-1)*SUM_W+:SUM_W];

    gap = 1'b0;
    desc_count = {DESC_CNT_W{1'b0}};
    for (d = 0; d < CPW; d = d + 1) begin
      weight = l_weight_reg[d*`CHV_WEIGHT_W+:`CHV_WEIGHT_W];
      weight_bad[d] = l_desc_valid_reg[d] && ((weight == 0) || (weight > `CHV_MAX_WEIGHT));
      overflow_bad[d] = l_desc_valid_reg[d] && (gap || (prefix[d*SUM_W+:SUM_W] > LANES));
      range_bad[d] = l_desc_valid_reg[d] &&
          (l_check_oor_reg[d] || ({{(12 - CHK_W) {1'b0}}, l_check_reg[d*CHK_W+:CHK_W]} >= m_reg));
      if (!l_desc_valid_reg[d]) begin
        gap = 1'b1;
      end
      desc_count = desc_count + {{(DESC_CNT_W - 1) {1'b0}}, l_desc_valid_reg[d]};
    end

    for (d = 1; d < CPW; d = d + 1) begin
      start_field[(d-1)*BANK_W+:BANK_W] = prefix[(d-1)*SUM_W+:BANK_W];
    end

    // active slots form a prefix, so the slot checks run on every slot and are cut at the
    // row total after the priority encode, which keeps the prefix sum off that path
    for (j = 0; j < LANES; j = j + 1) begin
      active[j] = (j < total);
      var_bad[j]  = l_var_oor_reg[j] || ({{(13 - VAR_W) {1'b0}}, l_var_reg[j*VAR_W+:VAR_W]} >= n_reg);
      bank_bad[j] = 1'b0;
      for (i = 0; i < j; i = i + 1) begin
        if (l_var_reg[i*VAR_W+:BANK_W] == l_var_reg[j*VAR_W+:BANK_W]) begin
          bank_bad[j] = 1'b1;
        end
      end
    end
  end

  // faults that need no pass state, lowest index first
  reg                  early_fault;
  reg [`CHV_ERR_W-1:0] early_err;
  reg [           7:0] early_index;
  reg                  late_fault;
  reg [`CHV_ERR_W-1:0] late_err;
  reg [           7:0] late_index;
  reg [           7:0] var_index;
  reg [           7:0] bank_index;

  always @* begin
    early_fault = 1'b1;
    early_err   = `CHV_ERR_WEIGHT;
    early_index = 8'd0;
    if (|weight_bad) begin
      early_index = lowest_desc(weight_bad);
    end else if (|overflow_bad) begin
      early_err   = `CHV_ERR_ROW_OVERFLOW;
      early_index = lowest_desc(overflow_bad);
    end else if (|range_bad) begin
      early_err   = `CHV_ERR_CHECK_RANGE;
      early_index = lowest_desc(range_bad);
    end else begin
      early_fault = 1'b0;
    end

    var_index  = lowest_slot(var_bad);
    bank_index = lowest_slot(bank_bad);
    late_fault = 1'b1;
    late_err   = `CHV_ERR_VAR_RANGE;
    late_index = var_index;
    if ((|var_bad) && ({24'd0, var_index} < {{(32 - SUM_W) {1'b0}}, total})) begin
      late_index = var_index;
    end else if ((|bank_bad) && ({24'd0, bank_index} < {{(32 - SUM_W) {1'b0}}, total})) begin
      late_err   = `CHV_ERR_BANK_CONFLICT;
      late_index = bank_index;
    end else begin
      late_fault = 1'b0;
    end
  end

  // bank crossbar of stage B
  reg [       LANES-1:0] cross_hit;
  reg [LANES*BROW_W-1:0] cross_row;

  always @* begin
    for (b = 0; b < LANES; b = b + 1) begin
      cross_hit[b] = 1'b0;
      cross_row[b*BROW_W+:BROW_W] = {BROW_W{1'b0}};
      for (j = 0; j < LANES; j = j + 1) begin
        if (b_active_reg[j] && ({{(32 - BANK_W) {1'b0}}, b_var_reg[j*VAR_W+:BANK_W]} == b)) begin
          cross_hit[b] = 1'b1;
          cross_row[b*BROW_W+:BROW_W] = cross_row[b*BROW_W+:BROW_W] |
              b_var_reg[j*VAR_W+BANK_W+:BROW_W];
        end
      end
    end
  end

  // pass state lookups of stage S
  reg [       LANES-1:0] bank_hit;
  reg [LANES*BROW_W-1:0] bank_row;
  reg [       LANES-1:0] bank_var_seen;
  reg [       LANES-1:0] bank_layer_seen;
  reg [       LANES-1:0] slot_var_seen;
  reg [       LANES-1:0] slot_layer_seen;
  reg [       LANES-1:0] layer_bad;

  always @* begin
    bank_hit = s_bank_hit_reg;
    bank_row = s_bank_row_reg;
    for (b = 0; b < LANES; b = b + 1) begin
      bank_var_seen[b]   = var_seen_reg[bank_row[b*BROW_W+:BROW_W]*LANES+b];
      bank_layer_seen[b] = layer_seen_reg[bank_row[b*BROW_W+:BROW_W]*LANES+b];
    end

    for (j = 0; j < LANES; j = j + 1) begin
      slot_var_seen[j] = bank_var_seen[s_slot_bank_reg[j*BANK_W+:BANK_W]];
      slot_layer_seen[j] = bank_layer_seen[s_slot_bank_reg[j*BANK_W+:BANK_W]];
      layer_bad[j] = s_active_reg[j] && slot_layer_seen[j];
    end
  end

  // row fault in table order of the codes
  reg                  row_fault;
  reg [`CHV_ERR_W-1:0] row_err;
  reg [           7:0] row_index;

  always @* begin
    row_fault = 1'b1;
    row_err   = s_early_err_reg;
    row_index = s_early_index_reg;
    if (s_early_fault_reg) begin
      row_err = s_early_err_reg;
    end else if (s_repeat_reg) begin
      row_err   = `CHV_ERR_CHECK_REPEAT;
      row_index = {{(8 - DESC_W) {1'b0}}, s_repeat_index_reg};
    end else if (s_late_fault_reg) begin
      row_err   = s_late_err_reg;
      row_index = s_late_index_reg;
    end else if (|layer_bad) begin
      row_err   = `CHV_ERR_LAYER_REPEAT;
      row_index = lowest_slot(layer_bad);
    end else begin
      row_fault = 1'b0;
    end
  end

  // lowest set bit by a tree of halves, whose depth grows with the log of the width
  // lowest_desc leaves out the zero case, because every caller first tests for a set bit
  function [7:0] lowest_desc;
    input [CPW-1:0] bits;
    reg [CPW-1:0] any;
    reg [CPW*8-1:0] index;
    integer span;
    integer node;
    begin
      any   = bits;
      index = {(CPW * 8) {1'b0}};
      for (span = 2; span <= CPW; span = span * 2) begin
        for (node = 0; node < CPW / span; node = node + 1) begin
          index[node*8+:8] = any[2*node] ? index[2*node*8+:8] : index[(2*node+1)*8+:8] | span[8:1];
          any[node] = any[2*node] | any[2*node+1];
        end
      end
      lowest_desc = index[7:0];
    end
  endfunction

  // 0 when no bit is set
  function [7:0] lowest_slot;
    input [LANES-1:0] bits;
    reg [LANES-1:0] any;
    reg [LANES*8-1:0] index;
    integer span;
    integer node;
    begin
      any   = bits;
      index = {(LANES * 8) {1'b0}};
      for (span = 2; span <= LANES; span = span * 2) begin
        for (node = 0; node < LANES / span; node = node + 1) begin
          index[node*8+:8] = any[2*node] ? index[2*node*8+:8] : index[(2*node+1)*8+:8] | span[8:1];
          any[node] = any[2*node] | any[2*node+1];
        end
      end
      lowest_slot = any[0] ? index[7:0] : 8'd0;
    end
  endfunction

  // descriptor walk of stage A, one check seen bit read and set per cycle
  // the table memory keeps its read data while it is not read, so a held row needs no copy
  wire [CHK_W-1:0] walk_check;
  wire             walk_repeat;
  wire             walk_more;
  wire             hold;

  assign walk_check = row_check[a_desc_reg*CHK_W+:CHK_W];
  assign walk_repeat = row_desc_valid[a_desc_reg] && check_seen_reg[walk_check];
  assign walk_more = |((row_desc_valid >> a_desc_reg) >> 1);
  assign hold = a_valid_reg && a_forward_reg && walk_more;

  always @(posedge clk) begin
    if (!rst_n) begin
      a_desc_reg   <= {DESC_W{1'b0}};
      a_repeat_reg <= 1'b0;
    end else if (hold) begin
      a_desc_reg   <= a_desc_reg + 1'b1;
      a_repeat_reg <= a_repeat_reg || walk_repeat;
    end else begin
      a_desc_reg   <= {DESC_W{1'b0}};
      a_repeat_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!a_repeat_reg) begin
      a_repeat_index_reg <= a_desc_reg;
    end
  end

  // a row fault drops the rows behind it
  wire fault_found;

  assign fault_found = s_valid_reg && s_forward_reg && row_fault;

  // issue and end of pass
  wire drained;
  wire issue;
  wire last_issue;
  wire totals_edges_bad;
  wire totals_checks_bad;

  assign drained = !a_valid_reg && !l_valid_reg && !b_valid_reg && !s_valid_reg && !c_valid_reg;
  assign issue = ((state_reg == PASS_FORWARD) || (state_reg == PASS_BACKWARD)) && !hold;
  assign last_issue = (state_reg == PASS_FORWARD) ? (issue_row_reg == w_reg[ROW_W-1:0] - 1'b1) :
      (issue_row_reg == {ROW_W{1'b0}});
  assign totals_edges_bad = (edges_reg > E_MAX);
  assign totals_checks_bad = ({1'b0, checks_reg} < {{(DESC_SUM_W + 1 - 12) {1'b0}}, m_reg});

  assign finish = drained && (((state_reg == PASS_FORWARD_DRAIN) &&
      (fault_reg || totals_edges_bad || totals_checks_bad)) || (state_reg == PASS_BACKWARD_DRAIN));
  assign finish_failed = (state_reg == PASS_FORWARD_DRAIN);
  assign finish_err = fault_reg ? fault_err_reg :
      totals_edges_bad ? `CHV_ERR_EDGES : `CHV_ERR_CHECK_MISSING;
  assign finish_row = fault_reg ? fault_row_reg : 10'd0;
  assign finish_index = fault_reg ? fault_index_reg : 8'd0;
  assign busy = (state_reg != PASS_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= PASS_IDLE;
      issue_row_reg <= {ROW_W{1'b0}};
      fault_reg <= 1'b0;
      fault_err_reg <= `CHV_ERR_NONE;
      fault_row_reg <= 10'd0;
      fault_index_reg <= 8'd0;
      n_reg <= 13'd0;
      m_reg <= 12'd0;
      w_reg <= 10'd0;
    end else begin
      case (state_reg)
        PASS_IDLE: begin
          if (start) begin
            n_reg <= start_n;
            m_reg <= start_m;
            w_reg <= start_w;
            fault_reg <= 1'b0;
            state_reg <= PASS_DIMS;
          end
        end

        PASS_DIMS: begin
          issue_row_reg <= {ROW_W{1'b0}};
          if (dims_bad) begin
            fault_reg <= 1'b1;
            fault_err_reg <= `CHV_ERR_DIMS;
            fault_row_reg <= 10'd0;
            fault_index_reg <= 8'd0;
            state_reg <= PASS_FORWARD_DRAIN;
          end else begin
            state_reg <= PASS_FORWARD;
          end
        end

        PASS_FORWARD: begin
          if (issue) begin
            issue_row_reg <= issue_row_reg + 1'b1;
          end
          if (fault_found || (issue && last_issue)) begin
            state_reg <= PASS_FORWARD_DRAIN;
          end
        end

        PASS_FORWARD_DRAIN: begin
          if (finish) begin
            state_reg <= PASS_IDLE;
          end else if (drained) begin
            issue_row_reg <= w_reg[ROW_W-1:0] - 1'b1;
            state_reg <= PASS_BACKWARD;
          end
        end

        PASS_BACKWARD: begin
          issue_row_reg <= issue_row_reg - 1'b1;
          if (last_issue) begin
            state_reg <= PASS_BACKWARD_DRAIN;
          end
        end

        PASS_BACKWARD_DRAIN: begin
          if (finish) begin
            state_reg <= PASS_IDLE;
          end
        end

        default: state_reg <= PASS_IDLE;
      endcase

      if (fault_found) begin
        fault_reg <= 1'b1;
        fault_err_reg <= row_err;
        fault_row_reg <= {{(10 - ROW_W) {1'b0}}, s_row_reg};
        fault_index_reg <= row_index;
      end
    end
  end

  // stage valids
  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      l_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
      s_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= (issue || hold) && !fault_found;
      l_valid_reg <= a_valid_reg && !hold && !fault_found;
      b_valid_reg <= l_valid_reg && !fault_found;
      s_valid_reg <= b_valid_reg && !fault_found;
      c_valid_reg <= s_valid_reg && !fault_found;
    end
  end

  // stage data, qualified by the valids above
  always @(posedge clk) begin
    if (!hold) begin
      a_forward_reg <= (state_reg == PASS_FORWARD);
      a_row_reg <= issue_row_reg;
    end

    l_forward_reg <= a_forward_reg;
    l_row_reg <= a_row_reg;
    l_var_reg <= row_var;
    l_var_oor_reg <= row_var_oor;
    l_check_reg <= row_check;
    l_check_oor_reg <= row_check_oor;
    l_weight_reg <= row_weight;
    l_desc_valid_reg <= row_desc_valid;
    l_layer_end_reg <= row_layer_end;
    l_repeat_reg <= a_repeat_reg || walk_repeat;
    l_repeat_index_reg <= a_repeat_reg ? a_repeat_index_reg : a_desc_reg;

    b_forward_reg <= l_forward_reg;
    b_row_reg <= l_row_reg;
    b_var_reg <= l_var_reg;
    b_active_reg <= active;
    b_layer_end_reg <= l_layer_end_reg;
    b_repeat_reg <= l_repeat_reg;
    b_repeat_index_reg <= l_repeat_index_reg;
    b_early_fault_reg <= early_fault;
    b_early_err_reg <= early_err;
    b_early_index_reg <= early_index;
    b_late_fault_reg <= late_fault;
    b_late_err_reg <= late_err;
    b_late_index_reg <= late_index;
    b_start_reg <= start_field;
    b_slots_reg <= total[SLOTS_W-1:0];
    b_desc_count_reg <= desc_count;

    s_forward_reg <= b_forward_reg;
    s_row_reg <= b_row_reg;
    s_active_reg <= b_active_reg;
    for (j = 0; j < LANES; j = j + 1) begin
      s_slot_bank_reg[j*BANK_W+:BANK_W] <= b_var_reg[j*VAR_W+:BANK_W];
    end
    s_bank_hit_reg <= cross_hit;
    s_bank_row_reg <= cross_row;
    s_layer_end_reg <= b_layer_end_reg;
    s_repeat_reg <= b_repeat_reg;
    s_repeat_index_reg <= b_repeat_index_reg;
    s_early_fault_reg <= b_early_fault_reg;
    s_early_err_reg <= b_early_err_reg;
    s_early_index_reg <= b_early_index_reg;
    s_late_fault_reg <= b_late_fault_reg;
    s_late_err_reg <= b_late_err_reg;
    s_late_index_reg <= b_late_index_reg;
    s_start_reg <= b_start_reg;
    s_slots_reg <= b_slots_reg;
    s_desc_count_reg <= b_desc_count_reg;

    c_forward_reg <= s_forward_reg;
    c_row_reg <= s_row_reg;
    c_occur_reg <= s_active_reg & ~slot_var_seen;
    c_start_reg <= s_start_reg;
    c_slots_reg <= s_slots_reg;
  end

  // pass state and totals
  always @(posedge clk) begin
    if (state_reg == PASS_DIMS) begin
      var_seen_reg <= {N_MAX{1'b0}};
      layer_seen_reg <= {N_MAX{1'b0}};
      edges_reg <= {EDGE_SUM_W{1'b0}};
      checks_reg <= {DESC_SUM_W{1'b0}};
    end else if ((state_reg == PASS_FORWARD_DRAIN) && drained) begin
      var_seen_reg <= {N_MAX{1'b0}};
    end else if (s_valid_reg) begin
      for (b = 0; b < LANES; b = b + 1) begin
        if (bank_hit[b]) begin
          var_seen_reg[bank_row[b*BROW_W+:BROW_W]*LANES+b] <= 1'b1;
        end
      end

      if (s_forward_reg) begin
        if (s_layer_end_reg) begin
          layer_seen_reg <= {N_MAX{1'b0}};
        end else begin
          for (b = 0; b < LANES; b = b + 1) begin
            if (bank_hit[b]) begin
              layer_seen_reg[bank_row[b*BROW_W+:BROW_W]*LANES+b] <= 1'b1;
            end
          end
        end

        edges_reg  <= edges_reg + {{(EDGE_SUM_W - SLOTS_W) {1'b0}}, s_slots_reg};
        checks_reg <= checks_reg + {{(DESC_SUM_W - DESC_CNT_W) {1'b0}}, s_desc_count_reg};
      end
    end
  end

  // check seen bits, set by the descriptor walk
  always @(posedge clk) begin
    if (state_reg == PASS_DIMS) begin
      check_seen_reg <= {M_MAX{1'b0}};
    end else if (a_valid_reg && a_forward_reg && row_desc_valid[a_desc_reg]) begin
      check_seen_reg[walk_check] <= 1'b1;
    end
  end

  assign row_rd_en = issue;
  assign row_rd_addr = issue_row_reg;

  assign flag_wr_en = c_valid_reg;
  assign flag_wr_forward = c_forward_reg;
  assign flag_wr_addr = c_row_reg;
  assign flag_wr_occur = c_occur_reg;
  assign flag_wr_start = c_start_reg;
  assign flag_wr_slots = c_slots_reg;

endmodule
