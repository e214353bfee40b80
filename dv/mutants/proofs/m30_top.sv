  `default_nettype none

  // sizes
  localparam LANES = $bits(in_u_code__de_lane_valid);
  localparam VAR_W = $bits(in_u_code__de_lane_var) / LANES;
  localparam BANK_W = $clog2(LANES);
  localparam ROW_W = $bits(mutant_u_code__is_row);
  localparam W_MAX = 1 << ROW_W;

  `include "m30_codes.svh"

  // code unit
  wire sweep_valid = mutant_u_code__is_valid;
  wire sweep_advance = mutant_u_code__pipe_adv_front;
  wire [ROW_W-1:0] sweep_row = mutant_u_code__is_row;
  wire jobs_active = mutant_u_code__jobs_active;
  wire commit_req = mutant_u_code__commit_req;
  wire [$bits(in_u_code__code_state)-1:0] code_state = in_u_code__code_state;
  wire [$bits(in_u_code__code_err)-1:0] code_err = in_u_code__code_err;
  wire [$bits(in_u_code__code_w)-1:0] code_w = in_u_code__code_w;
  wire [$bits(in_u_code__code_n)-1:0] code_n = in_u_code__code_n;
  wire [LANES*VAR_W-1:0] lane_var = in_u_code__de_lane_var;
  wire [LANES-1:0] lane_valid = in_u_code__de_lane_valid;
  wire [LANES-1:0] lane_first = in_u_code__de_lane_first;

  `include "m30_code_monitor.svh"

  // job queue
  wire [$bits(mutant_u_regs_q__code_state)-1:0] regs_code_state = mutant_u_regs_q__code_state;
  wire [$bits(mutant_u_regs_q__code_err)-1:0] regs_code_err = mutant_u_regs_q__code_err;
  wire regs_run_active = mutant_u_regs_q__run_active;
  wire regs_jobs_active = in_u_regs_q__jobs_active;
  wire regs_commit_req = in_u_regs_q__commit_req;
  wire regs_jobq_valid = in_u_regs_q__jobq_valid;
  wire [$bits(in_u_regs_q__jobq_head_err)-1:0] regs_head_err = in_u_regs_q__jobq_head_err;

  `include "m30_regs_monitor.svh"

  // bank ports
  localparam BROW_W = $bits(mutant_u_vnu_rd_bank_row_reg) / LANES;

  if (BANK_W + BROW_W != VAR_W) begin : g_layout
    $error("a variable is not its bank row above its bank");
  end

  if (LANES != 16) begin : g_banks
    $error("the bank lists name 16 banks");
  end

  wire [LANES-1:0] bank_init_en = {
      mutant_u_vnu_g_bank_15__u_bank_init_en,
      mutant_u_vnu_g_bank_14__u_bank_init_en,
      mutant_u_vnu_g_bank_13__u_bank_init_en,
      mutant_u_vnu_g_bank_12__u_bank_init_en,
      mutant_u_vnu_g_bank_11__u_bank_init_en,
      mutant_u_vnu_g_bank_10__u_bank_init_en,
      mutant_u_vnu_g_bank_9__u_bank_init_en,
      mutant_u_vnu_g_bank_8__u_bank_init_en,
      mutant_u_vnu_g_bank_7__u_bank_init_en,
      mutant_u_vnu_g_bank_6__u_bank_init_en,
      mutant_u_vnu_g_bank_5__u_bank_init_en,
      mutant_u_vnu_g_bank_4__u_bank_init_en,
      mutant_u_vnu_g_bank_3__u_bank_init_en,
      mutant_u_vnu_g_bank_2__u_bank_init_en,
      mutant_u_vnu_g_bank_1__u_bank_init_en,
      mutant_u_vnu_g_bank_0__u_bank_init_en
  };
  wire [LANES*BROW_W-1:0] bank_init_row = {
      mutant_u_vnu_g_bank_15__u_bank_init_row,
      mutant_u_vnu_g_bank_14__u_bank_init_row,
      mutant_u_vnu_g_bank_13__u_bank_init_row,
      mutant_u_vnu_g_bank_12__u_bank_init_row,
      mutant_u_vnu_g_bank_11__u_bank_init_row,
      mutant_u_vnu_g_bank_10__u_bank_init_row,
      mutant_u_vnu_g_bank_9__u_bank_init_row,
      mutant_u_vnu_g_bank_8__u_bank_init_row,
      mutant_u_vnu_g_bank_7__u_bank_init_row,
      mutant_u_vnu_g_bank_6__u_bank_init_row,
      mutant_u_vnu_g_bank_5__u_bank_init_row,
      mutant_u_vnu_g_bank_4__u_bank_init_row,
      mutant_u_vnu_g_bank_3__u_bank_init_row,
      mutant_u_vnu_g_bank_2__u_bank_init_row,
      mutant_u_vnu_g_bank_1__u_bank_init_row,
      mutant_u_vnu_g_bank_0__u_bank_init_row
  };
  wire [LANES-1:0] bank_os_en = {
      mutant_u_vnu_g_bank_15__u_bank_os_en,
      mutant_u_vnu_g_bank_14__u_bank_os_en,
      mutant_u_vnu_g_bank_13__u_bank_os_en,
      mutant_u_vnu_g_bank_12__u_bank_os_en,
      mutant_u_vnu_g_bank_11__u_bank_os_en,
      mutant_u_vnu_g_bank_10__u_bank_os_en,
      mutant_u_vnu_g_bank_9__u_bank_os_en,
      mutant_u_vnu_g_bank_8__u_bank_os_en,
      mutant_u_vnu_g_bank_7__u_bank_os_en,
      mutant_u_vnu_g_bank_6__u_bank_os_en,
      mutant_u_vnu_g_bank_5__u_bank_os_en,
      mutant_u_vnu_g_bank_4__u_bank_os_en,
      mutant_u_vnu_g_bank_3__u_bank_os_en,
      mutant_u_vnu_g_bank_2__u_bank_os_en,
      mutant_u_vnu_g_bank_1__u_bank_os_en,
      mutant_u_vnu_g_bank_0__u_bank_os_en
  };
  wire [LANES-1:0] bank_os_first = {
      mutant_u_vnu_g_bank_15__os_first,
      mutant_u_vnu_g_bank_14__os_first,
      mutant_u_vnu_g_bank_13__os_first,
      mutant_u_vnu_g_bank_12__os_first,
      mutant_u_vnu_g_bank_11__os_first,
      mutant_u_vnu_g_bank_10__os_first,
      mutant_u_vnu_g_bank_9__os_first,
      mutant_u_vnu_g_bank_8__os_first,
      mutant_u_vnu_g_bank_7__os_first,
      mutant_u_vnu_g_bank_6__os_first,
      mutant_u_vnu_g_bank_5__os_first,
      mutant_u_vnu_g_bank_4__os_first,
      mutant_u_vnu_g_bank_3__os_first,
      mutant_u_vnu_g_bank_2__os_first,
      mutant_u_vnu_g_bank_1__os_first,
      mutant_u_vnu_g_bank_0__os_first
  };
  wire [LANES*BROW_W-1:0] bank_os_row = {
      mutant_u_vnu_g_bank_15__u_bank_os_row,
      mutant_u_vnu_g_bank_14__u_bank_os_row,
      mutant_u_vnu_g_bank_13__u_bank_os_row,
      mutant_u_vnu_g_bank_12__u_bank_os_row,
      mutant_u_vnu_g_bank_11__u_bank_os_row,
      mutant_u_vnu_g_bank_10__u_bank_os_row,
      mutant_u_vnu_g_bank_9__u_bank_os_row,
      mutant_u_vnu_g_bank_8__u_bank_os_row,
      mutant_u_vnu_g_bank_7__u_bank_os_row,
      mutant_u_vnu_g_bank_6__u_bank_os_row,
      mutant_u_vnu_g_bank_5__u_bank_os_row,
      mutant_u_vnu_g_bank_4__u_bank_os_row,
      mutant_u_vnu_g_bank_3__u_bank_os_row,
      mutant_u_vnu_g_bank_2__u_bank_os_row,
      mutant_u_vnu_g_bank_1__u_bank_os_row,
      mutant_u_vnu_g_bank_0__u_bank_os_row
  };

  // the pick's bank row, visited since its last load
  wire [BANK_W-1:0] pick_bank = pick[BANK_W-1:0];
  wire [BROW_W-1:0] pick_row = pick[VAR_W-1:BANK_W];
  wire pick_init = bank_init_en[pick_bank] && bank_init_row[pick_bank*BROW_W+:BROW_W] == pick_row;
  wire pick_visit = bank_os_en[pick_bank] && bank_os_row[pick_bank*BROW_W+:BROW_W] == pick_row;
  logic visited = 1'b0;

  always_ff @(posedge clk) begin
    if (pick_init) begin
      visited <= 1'b0;
    end else if (pick_visit) begin
      visited <= 1'b1;
    end
  end

  // run controller states of chv_bt
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_INIT = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_RESULT = 3'd3;
  localparam [2:0] ST_SEND = 3'd4;
  localparam [2:0] ST_SEARCH = 3'd5;
  localparam [2:0] ST_PRIOR = 3'd6;
  localparam [2:0] ST_LAUNCH = 3'd7;

  wire [2:0] run_state = mutant_u_bt_state_reg;
  wire sweeping = run_state == ST_RUN || run_state == ST_SEARCH || run_state == ST_PRIOR ||
      run_state == ST_LAUNCH;
  wire decoding = sweeping || run_state == ST_INIT;
  wire init_write = mutant_u_bt_init_wr_en_reg;

  // issue and decode
  wire issue_valid = mutant_u_bt_u_pipe_issue_valid_reg;
  wire [ROW_W-1:0] issue_row = mutant_u_bt_u_pipe_issue_row_reg;
  wire de_valid = mutant_u_bt_u_pipe_de_valid_reg;
  wire [ROW_W-1:0] de_row = mutant_u_bt_u_pipe_de_row_reg;
  wire de_pick_first = de_valid && |(pick_lane & lane_first);
  wire de_pick_plain = de_valid && |(pick_lane & ~lane_first);

  // lanes of a pipeline stage
  function automatic [LANES-1:0] stage_pick(input [LANES*VAR_W-1:0] vars,
                                            input [LANES-1:0] active, input [VAR_W-1:0] pick);
    for (int lane = 0; lane < LANES; lane++) begin
      stage_pick[lane] = active[lane] && vars[lane*VAR_W+:VAR_W] == pick;
    end
  endfunction

  // every active lane has a bank of its own, which holds the lane's row
  function automatic stage_ok(input [LANES*VAR_W-1:0] vars, input [LANES-1:0] active,
                              input [LANES-1:0] bank_active, input [LANES*BROW_W-1:0] bank_row);
    logic [LANES-1:0] hit;
    logic [BANK_W-1:0] bank;
    stage_ok = 1'b1;
    hit = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      bank = vars[lane*VAR_W+:BANK_W];
      if (active[lane]) begin
        hit[bank] = 1'b1;
        if (bank_row[bank*BROW_W+:BROW_W] != vars[lane*VAR_W+BANK_W+:BROW_W]) stage_ok = 1'b0;
      end
      for (int other = 0; other < lane; other++) begin
        if (active[lane] && active[other] && bank == vars[other*VAR_W+:BANK_W]) stage_ok = 1'b0;
      end
    end
    if (bank_active != hit) stage_ok = 1'b0;
  endfunction

  // rd stage
  wire rd_valid = mutant_u_bt_u_pipe_rd_valid_reg;
  wire [LANES*VAR_W-1:0] rd_var = mutant_u_vnu_rd_lane_var_reg;
  wire [LANES-1:0] rd_active = mutant_u_vnu_rd_lane_active_reg;
  wire [LANES-1:0] rd_first = mutant_u_vnu_rd_lane_first_reg;
  wire [LANES-1:0] rd_pick = stage_pick(rd_var, rd_active, pick);
  wire rd_ok = stage_ok(rd_var, rd_active, mutant_u_vnu_rd_bank_active_reg,
                        mutant_u_vnu_rd_bank_row_reg);
  wire rd_pick_first = rd_valid && |(rd_pick & rd_first);
  wire rd_pick_plain = rd_valid && |(rd_pick & ~rd_first);

  // sc stage
  wire sc_valid = mutant_u_bt_u_pipe_sc_valid_reg;
  wire [LANES*VAR_W-1:0] sc_var = mutant_u_vnu_sc_lane_var_reg;
  wire [LANES-1:0] sc_active = mutant_u_vnu_sc_lane_active_reg;
  wire [LANES-1:0] sc_first = mutant_u_vnu_sc_lane_first_reg;
  wire [LANES-1:0] sc_pick = stage_pick(sc_var, sc_active, pick);
  wire sc_ok = stage_ok(sc_var, sc_active, mutant_u_vnu_sc_bank_active_reg,
                        mutant_u_vnu_sc_bank_row_reg);
  wire sc_pick_first = sc_valid && |(sc_pick & sc_first);
  wire sc_pick_plain = sc_valid && |(sc_pick & ~sc_first);

  // wb stage
  wire wb_valid = mutant_u_bt_u_pipe_wb_valid_reg;
  wire [LANES*VAR_W-1:0] wb_var = mutant_u_vnu_wb_lane_var_reg;
  wire [LANES-1:0] wb_active = mutant_u_vnu_wb_lane_active_reg;
  wire [LANES-1:0] wb_first = mutant_u_vnu_wb_lane_first_reg;
  wire [LANES-1:0] wb_pick = stage_pick(wb_var, wb_active, pick);
  wire wb_ok = stage_ok(wb_var, wb_active, mutant_u_vnu_wb_bank_active_reg,
                        mutant_u_vnu_wb_bank_row_reg);
  wire wb_pick_first = wb_valid && |(wb_pick & wb_first);
  wire wb_pick_plain = wb_valid && |(wb_pick & ~wb_first);

  // pa stage
  wire pa_valid = mutant_u_bt_u_pipe_pa_valid_reg;
  wire [LANES*VAR_W-1:0] pa_var = mutant_u_vnu_pa_lane_var_reg;
  wire [LANES-1:0] pa_active = mutant_u_vnu_pa_lane_active_reg;
  wire [LANES-1:0] pa_first = mutant_u_vnu_pa_lane_first_reg;
  wire [LANES-1:0] pa_pick = stage_pick(pa_var, pa_active, pick);
  wire pa_ok = stage_ok(pa_var, pa_active, mutant_u_vnu_pa_bank_active_reg,
                        mutant_u_vnu_pa_bank_row_reg);
  wire pa_pick_first = pa_valid && |(pa_pick & pa_first);
  wire pa_pick_plain = pa_valid && |(pa_pick & ~pa_first);

  // os stage, where the touch bits leave the banks through the lanes' offers
  wire os_valid = mutant_u_bt_u_pipe_os_valid_reg;
  wire os_ok = stage_ok(mutant_u_vnu_os_lane_var_reg, mutant_u_vnu_os_lane_active_reg,
                        mutant_u_vnu_os_bank_active_reg, mutant_u_vnu_os_bank_row_reg);

  // a lane of the pick with its first flag in a later stage or at the banks
  wire first_after_pa = pick_visit && bank_os_first[pick_bank];
  wire first_after_wb = first_after_pa || pa_pick_first;
  wire first_after_sc = first_after_wb || wb_pick_first;
  wire first_after_rd = first_after_sc || sc_pick_first;
  wire first_after_de = first_after_rd || rd_pick_first;
  wire pipe_empty = !de_valid && !rd_valid && !sc_valid && !wb_valid && !pa_valid && !os_valid;

  always_comb begin
    if (reset_done) begin
      // what the code, queue and search steps assert of their units
      assume (code_first_ok);
      assume (code_banks_ok);
      assume (code_held_ok);
      assume (code_size_ok);
      assume (code_err_ok);
      assume (regs_commit_ok);
      assume (regs_active_ok);
      assume (regs_job_ok);
      assume (!in_u_bt_u_search__trial_go || mutant_u_bt_u_search__launch);

      // assumptions of the code and bank steps
      assert (!sweep_read || frozen);
      assert (!(|(bank_init_en & bank_os_en)));
      assert (!pick_visit || bank_os_first[pick_bank] || visited);

      // run controller
      assert (!anchor_before || was_frozen);
      assert (!decoding || (committed && frozen));
      assert (!(run_state == ST_IDLE || run_state == ST_INIT || run_state == ST_SEND) ||
              (pipe_empty && !issue_valid));
      assert (run_state != ST_RESULT ||
              (!issue_valid && !de_valid && !rd_valid && !sc_valid && !wb_valid && !pa_valid));
      assert (!init_write || pipe_empty);
      assert (!init_write || run_state == ST_INIT ||
              (run_state == ST_RUN && issue_valid && issue_row == 0));

      // rows in order of the run
      assert (!issue_valid || issue_row < code_w);
      assert (!(issue_valid && issue_row != 0) || (de_valid && run && run_row + 1'b1 == issue_row));
      assert (!de_valid || (run && run_row == de_row));

      // stage lanes
      assert (!rd_valid || rd_ok);
      assert (!sc_valid || sc_ok);
      assert (!wb_valid || wb_ok);
      assert (!pa_valid || pa_ok);
      assert (!os_valid || os_ok);

      // a plain lane of the pick has its first flag ahead
      assert (visited || !de_pick_plain || first_after_de);
      assert (visited || !rd_pick_plain || first_after_rd);
      assert (visited || !sc_pick_plain || first_after_sc);
      assert (visited || !wb_pick_plain || first_after_wb);
      assert (visited || !pa_pick_plain || first_after_pa);
      assert (visited || !(sweeping && run && run_seen &&
                           (de_valid || !issue_valid || issue_row != 0)) || first_after_de);
    end
  end

  `default_nettype wire
