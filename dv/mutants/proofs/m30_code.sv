  `default_nettype none

  // sizes
  localparam LANES = $bits(mutant_de_lane_valid);
  localparam VAR_W = $bits(mutant_de_lane_var) / LANES;
  localparam BANK_W = $clog2(LANES);
  localparam ROW_W = $bits(in_is_row);
  localparam W_MAX = 1 << ROW_W;

  `include "m30_codes.svh"
  localparam [1:0] CODE_CHECKING = 2'd1;

  // code unit
  wire sweep_valid = in_is_valid;
  wire sweep_advance = in_pipe_adv_front;
  wire [ROW_W-1:0] sweep_row = in_is_row;
  wire jobs_active = in_jobs_active;
  wire commit_req = in_commit_req;
  wire [$bits(mutant_code_state)-1:0] code_state = mutant_code_state;
  wire [$bits(mutant_code_err)-1:0] code_err = mutant_code_err;
  wire [$bits(mutant_code_w)-1:0] code_w = mutant_code_w;
  wire [$bits(mutant_code_n)-1:0] code_n = mutant_code_n;
  wire [LANES*VAR_W-1:0] lane_var = mutant_de_lane_var;
  wire [LANES-1:0] lane_valid = mutant_de_lane_valid;
  wire [LANES-1:0] lane_first = mutant_de_lane_first;

  `include "m30_code_monitor.svh"

  // table and flag rows
  localparam CPW = $bits(mutant_de_desc_valid);
  localparam CHK_W = $bits(mutant_de_desc_check) / CPW;
  localparam WEIGHT_W = $bits(mutant_u_check_l_weight_reg) / CPW;
  localparam TOTAL_W = WEIGHT_W + $clog2(CPW);
  localparam SLOTS_W = $bits(mutant_de_slots);
  localparam BROW_W = $bits(mutant_u_check_s_bank_row_reg) / LANES;
  localparam SLOT_FIELD_W = VAR_W + 1;
  localparam DESC_FIELD_W = CHK_W + 1 + WEIGHT_W + 1;
  localparam DESC_BASE = LANES * SLOT_FIELD_W;
  localparam TABLE_ROW_W = $bits(mutant_u_table_g_model_rdata_q);
  localparam FLAG_SLOTS = 2 * LANES + (CPW - 1) * BANK_W;
  localparam FLAG_ROW_W = $bits(mutant_u_flags_g_model_rdata_q);
  localparam COUNT_W = $bits(mutant_u_check_w_reg);

  if (TABLE_ROW_W != DESC_BASE + CPW * DESC_FIELD_W + 1 || FLAG_ROW_W != FLAG_SLOTS + SLOTS_W ||
      BANK_W + BROW_W != VAR_W) begin : g_layout
    $error("row layout differs from chv_code");
  end

  if (W_MAX != 4) begin : g_rows
    $error("the row lists name four rows");
  end

  wire [W_MAX*TABLE_ROW_W-1:0] table_rows = {
      mutant_u_table_g_model_mem_3_,
      mutant_u_table_g_model_mem_2_,
      mutant_u_table_g_model_mem_1_,
      mutant_u_table_g_model_mem_0_
  };
  wire [W_MAX*FLAG_ROW_W-1:0] flag_rows = {
      mutant_u_flags_g_model_mem_3_,
      mutant_u_flags_g_model_mem_2_,
      mutant_u_flags_g_model_mem_1_,
      mutant_u_flags_g_model_mem_0_
  };
  wire [TABLE_ROW_W-1:0] table_read = mutant_u_table_g_model_rdata_q;
  wire [FLAG_ROW_W-1:0] flag_read = mutant_u_flags_g_model_rdata_q;

  // row fields
  function automatic [CPW-1:0] row_desc_valid(input [TABLE_ROW_W-1:0] row);
    for (int desc = 0; desc < CPW; desc++) begin
      row_desc_valid[desc] = row[DESC_BASE+desc*DESC_FIELD_W+DESC_FIELD_W-1];
    end
  endfunction

  function automatic [CPW*WEIGHT_W-1:0] row_weights(input [TABLE_ROW_W-1:0] row);
    for (int desc = 0; desc < CPW; desc++) begin
      row_weights[desc*WEIGHT_W+:WEIGHT_W] = row[DESC_BASE+desc*DESC_FIELD_W+CHK_W+1+:WEIGHT_W];
    end
  endfunction

  function automatic [TOTAL_W-1:0] row_total(input [TABLE_ROW_W-1:0] row);
    row_total = '0;
    for (int desc = 0; desc < CPW; desc++) begin
      if (row[DESC_BASE+desc*DESC_FIELD_W+DESC_FIELD_W-1]) begin
        row_total = row_total + row[DESC_BASE+desc*DESC_FIELD_W+CHK_W+1+:WEIGHT_W];
      end
    end
  endfunction

  function automatic [SLOTS_W-1:0] row_slots(input [TABLE_ROW_W-1:0] row);
    row_slots = row_total(row);
  endfunction

  function automatic [LANES*VAR_W-1:0] row_vars(input [TABLE_ROW_W-1:0] row);
    for (int lane = 0; lane < LANES; lane++) begin
      row_vars[lane*VAR_W+:VAR_W] = row[lane*SLOT_FIELD_W+:VAR_W];
    end
  endfunction

  function automatic [LANES-1:0] row_active(input [TABLE_ROW_W-1:0] row);
    logic [TOTAL_W-1:0] total;
    total = row_total(row);
    for (int lane = 0; lane < LANES; lane++) row_active[lane] = lane < total;
  endfunction

  // a row that the check pass must fail
  function automatic row_bad(input [TABLE_ROW_W-1:0] row);
    logic [LANES-1:0] active;
    active = row_active(row);
    row_bad = row_total(row) > LANES;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int other = 0; other < lane; other++) begin
        if (active[lane] &&
            row[lane*SLOT_FIELD_W+:BANK_W] == row[other*SLOT_FIELD_W+:BANK_W]) begin
          row_bad = 1'b1;
        end
      end
    end
  endfunction

  function automatic [LANES-1:0] row_pick(input [TABLE_ROW_W-1:0] row, input [VAR_W-1:0] pick);
    logic [LANES-1:0] active;
    active = row_active(row);
    for (int lane = 0; lane < LANES; lane++) begin
      row_pick[lane] = active[lane] && row[lane*SLOT_FIELD_W+:VAR_W] == pick;
    end
  endfunction

  function automatic [LANES-1:0] row_hit(input [TABLE_ROW_W-1:0] row);
    logic [LANES-1:0] active;
    active = row_active(row);
    row_hit = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (active[lane]) row_hit[row[lane*SLOT_FIELD_W+:BANK_W]] = 1'b1;
    end
  endfunction

  function automatic row_slots_ok(input [TABLE_ROW_W-1:0] row, input [LANES*BANK_W-1:0] slot_bank,
                                  input [LANES*BROW_W-1:0] bank_row);
    logic [LANES-1:0] active;
    logic [BANK_W-1:0] bank;
    active = row_active(row);
    row_slots_ok = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      bank = row[lane*SLOT_FIELD_W+:BANK_W];
      if (active[lane] && (slot_bank[lane*BANK_W+:BANK_W] != bank ||
          bank_row[bank*BROW_W+:BROW_W] != row[lane*SLOT_FIELD_W+BANK_W+:BROW_W])) begin
        row_slots_ok = 1'b0;
      end
    end
  endfunction

  function automatic [TABLE_ROW_W-1:0] table_row(input [ROW_W-1:0] row);
    table_row = '0;
    for (int index = 0; index < W_MAX; index++) begin
      if (row == index) table_row = table_rows[index*TABLE_ROW_W+:TABLE_ROW_W];
    end
  endfunction

  function automatic [FLAG_ROW_W-1:0] flag_row(input [ROW_W-1:0] row);
    flag_row = '0;
    for (int index = 0; index < W_MAX; index++) begin
      if (row == index) flag_row = flag_rows[index*FLAG_ROW_W+:FLAG_ROW_W];
    end
  endfunction

  function automatic [W_MAX-1:0] rows_below(input [COUNT_W-1:0] count);
    for (int row = 0; row < W_MAX; row++) rows_below[row] = row < count;
  endfunction

  // stored rows
  // A row is good when its slot count and first flags are those the check pass writes for it,
  // so a lane of the pick without its first flag follows a row that holds the pick.
  wire [W_MAX-1:0] occur;
  wire [W_MAX-1:0] good;

  for (genvar row = 0; row < W_MAX; row++) begin : g_row
    wire [TABLE_ROW_W-1:0] entry = table_rows[row*TABLE_ROW_W+:TABLE_ROW_W];
    wire [FLAG_ROW_W-1:0] flags = flag_rows[row*FLAG_ROW_W+:FLAG_ROW_W];
    wire [LANES-1:0] pick_lanes = row_pick(entry, pick);

    assign occur[row] = |pick_lanes;
    assign good[row] = flags[FLAG_SLOTS+:SLOTS_W] == row_slots(entry) && !row_bad(entry) &&
        ((pick_lanes & ~flags[LANES-1:0]) == '0 || |(occur & rows_below(row)));
  end

  // check pass
  localparam [2:0] PASS_IDLE = 3'd0;
  localparam [2:0] PASS_DIMS = 3'd1;
  localparam [2:0] PASS_FORWARD = 3'd2;
  localparam [2:0] PASS_FORWARD_DRAIN = 3'd3;
  localparam [2:0] PASS_BACKWARD = 3'd4;
  localparam [2:0] PASS_BACKWARD_DRAIN = 3'd5;

  wire [2:0] pass_state = mutant_u_check_state_reg;
  wire [COUNT_W-1:0] code_rows = mutant_w_reg;
  wire [COUNT_W-1:0] pass_rows = mutant_u_check_w_reg;
  wire [ROW_W-1:0] pass_issue = mutant_u_check_issue_row_reg;
  wire pass_fault = mutant_u_check_fault_reg;
  wire [$bits(mutant_u_check_fault_err_reg)-1:0] pass_fault_err = mutant_u_check_fault_err_reg;
  wire [$bits(mutant_err_reg)-1:0] code_fault = mutant_err_reg;
  wire [$bits(mutant_u_check_var_seen_reg)-1:0] pass_seen = mutant_u_check_var_seen_reg;
  wire forward = pass_state == PASS_FORWARD || pass_state == PASS_FORWARD_DRAIN;
  wire backward = pass_state == PASS_BACKWARD || pass_state == PASS_BACKWARD_DRAIN;
  wire clean_forward = forward && !pass_fault;

  // stages
  wire a_valid = mutant_u_check_a_valid_reg;
  wire a_forward = mutant_u_check_a_forward_reg;
  wire [ROW_W-1:0] a_row = mutant_u_check_a_row_reg;
  wire [TABLE_ROW_W-1:0] a_table = table_row(a_row);

  wire l_valid = mutant_u_check_l_valid_reg;
  wire l_forward = mutant_u_check_l_forward_reg;
  wire [ROW_W-1:0] l_row = mutant_u_check_l_row_reg;
  wire [TABLE_ROW_W-1:0] l_table = table_row(l_row);
  wire [LANES*VAR_W-1:0] l_var = mutant_u_check_l_var_reg;
  wire [CPW-1:0] l_desc_valid = mutant_u_check_l_desc_valid_reg;
  wire [CPW*WEIGHT_W-1:0] l_weight = mutant_u_check_l_weight_reg;

  wire b_valid = mutant_u_check_b_valid_reg;
  wire b_forward = mutant_u_check_b_forward_reg;
  wire [ROW_W-1:0] b_row = mutant_u_check_b_row_reg;
  wire [TABLE_ROW_W-1:0] b_table = table_row(b_row);
  wire [LANES*VAR_W-1:0] b_var = mutant_u_check_b_var_reg;
  wire [LANES-1:0] b_active = mutant_u_check_b_active_reg;
  wire [SLOTS_W-1:0] b_slots = mutant_u_check_b_slots_reg;
  wire b_fault = mutant_u_check_b_early_fault_reg || mutant_u_check_b_late_fault_reg;

  wire s_valid = mutant_u_check_s_valid_reg;
  wire s_forward = mutant_u_check_s_forward_reg;
  wire [ROW_W-1:0] s_row = mutant_u_check_s_row_reg;
  wire [TABLE_ROW_W-1:0] s_table = table_row(s_row);
  wire [LANES-1:0] s_active = mutant_u_check_s_active_reg;
  wire [SLOTS_W-1:0] s_slots = mutant_u_check_s_slots_reg;
  wire [LANES*BANK_W-1:0] s_slot_bank = mutant_u_check_s_slot_bank_reg;
  wire [LANES-1:0] s_bank_hit = mutant_u_check_s_bank_hit_reg;
  wire [LANES*BROW_W-1:0] s_bank_row = mutant_u_check_s_bank_row_reg;
  wire s_fault = mutant_u_check_s_early_fault_reg || mutant_u_check_s_late_fault_reg;

  wire c_valid = mutant_u_check_c_valid_reg;
  wire c_forward = mutant_u_check_c_forward_reg;
  wire [ROW_W-1:0] c_row = mutant_u_check_c_row_reg;
  wire [TABLE_ROW_W-1:0] c_table = table_row(c_row);
  wire [LANES-1:0] c_occur = mutant_u_check_c_occur_reg;
  wire [SLOTS_W-1:0] c_slots = mutant_u_check_c_slots_reg;
  wire [LANES-1:0] c_pick = row_pick(c_table, pick);

  // row that follows each stage in a forward pass
  wire [ROW_W:0] a_next = (pass_state == PASS_FORWARD) ? {1'b0, pass_issue} : pass_rows[ROW_W:0];
  wire [ROW_W:0] l_next = a_valid ? {1'b0, a_row} : a_next;
  wire [ROW_W:0] b_next = l_valid ? {1'b0, l_row} : l_next;
  wire [ROW_W:0] s_next = b_valid ? {1'b0, b_row} : b_next;
  wire [ROW_W:0] c_next = s_valid ? {1'b0, s_row} : s_next;
  wire [ROW_W:0] written_next = c_valid ? {1'b0, c_row} : c_next;

  // rows read for a sweep
  wire [TABLE_ROW_W-1:0] run_table = table_row(run_row);
  wire [FLAG_ROW_W-1:0] run_flags = flag_row(run_row);

  // rows were read only while the code was frozen, as the top step asserts
  logic read_unfrozen = 1'b0;

  always_ff @(posedge clk) begin
    if (reset_done && sweep_read && !frozen) begin
      read_unfrozen <= 1'b1;
    end
  end

  always_comb begin
    assume (!read_unfrozen);
    if (reset_done) begin
      // facts the top step assumes
      assert (code_first_ok);
      assert (code_banks_ok);
      assert (code_held_ok);
      assert (code_size_ok);
      assert (code_err_ok);

      // stage contents in a forward pass
      if (clean_forward) begin
        assert (!l_valid || (l_forward && l_var == row_vars(l_table) &&
                             l_desc_valid == row_desc_valid(l_table) &&
                             l_weight == row_weights(l_table)));
        assert (!b_valid || (b_forward && b_var == row_vars(b_table) &&
                             b_active == row_active(b_table) &&
                             b_slots == row_slots(b_table) && (!row_bad(b_table) || b_fault)));
        assert (!s_valid || (s_forward && s_active == row_active(s_table) &&
                             s_slots == row_slots(s_table) && (!row_bad(s_table) || s_fault)));
        assert (!s_valid || row_bad(s_table) ||
                (s_bank_hit == row_hit(s_table) && row_slots_ok(s_table, s_slot_bank, s_bank_row)));
        assert (!c_valid || (c_forward && c_slots == row_slots(c_table) && !row_bad(c_table) &&
                             (c_occur & c_pick) == (|(occur & rows_below(c_row)) ? '0 : c_pick)));
        assert (!a_valid || {1'b0, a_row} + 1'b1 == a_next);
        assert (!l_valid || {1'b0, l_row} + 1'b1 == l_next);
        assert (!b_valid || {1'b0, b_row} + 1'b1 == b_next);
        assert (!s_valid || {1'b0, s_row} + 1'b1 == s_next);
        assert (!c_valid || {1'b0, c_row} + 1'b1 == c_next);
        assert (&(good | ~rows_below(written_next)));
        assert (pass_seen[pick] == |(occur & rows_below(c_next)));
      end
      if (forward && a_valid) begin
        assert (a_forward && table_read == a_table);
      end
      if (backward) begin
        assert (!(a_valid && a_forward) && !(l_valid && l_forward) && !(b_valid && b_forward) &&
                !(s_valid && s_forward) && !(c_valid && c_forward));
      end

      // pass and commit state
      assert (pass_state <= PASS_BACKWARD_DRAIN);
      assert (!(pass_state == PASS_IDLE || pass_state == PASS_DIMS) ||
              (!a_valid && !l_valid && !b_valid && !s_valid && !c_valid));
      assert (pass_state != PASS_FORWARD || pass_issue < pass_rows);
      assert (!(pass_state == PASS_FORWARD_DRAIN && !pass_fault) ||
              pass_issue == pass_rows[ROW_W-1:0]);
      assert (!(clean_forward || backward) || (pass_rows != 0 && pass_rows <= W_MAX));
      assert ((code_state == CODE_CHECKING) == (pass_state != PASS_IDLE));
      assert (code_state != CODE_CHECKING || code_rows == pass_rows);
      assert (!committed || (code_rows == pass_rows && pass_rows != 0 && pass_rows <= W_MAX));
      assert (!(committed || backward) || &(good | ~rows_below(pass_rows)));

      // fault codes
      assert (!pass_fault || pass_fault_err != ERR_NONE);
      assert (!b_valid || (mutant_u_check_b_early_err_reg != ERR_NONE &&
                           mutant_u_check_b_late_err_reg != ERR_NONE));
      assert (!s_valid || (mutant_u_check_s_early_err_reg != ERR_NONE &&
                           mutant_u_check_s_late_err_reg != ERR_NONE));
      assert (code_state != CODE_FAILED || code_fault != ERR_NONE);

      // sweep reads
      assert (!(run && frozen) || (table_read == run_table && flag_read == run_flags &&
                                   run_seen == |(occur & rows_below(run_row))));
    end
  end

  `default_nettype wire
