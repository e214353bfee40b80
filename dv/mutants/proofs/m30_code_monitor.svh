// any variable, held from power-up
logic [VAR_W-1:0] pick;

always_ff @(posedge clk) pick <= pick;

// table writes and commits wait for the end of the jobs
wire committed = code_state == CODE_COMMITTED;
wire frozen = committed && jobs_active && !commit_req;
wire sweep_read = sweep_valid && sweep_advance;
logic [LANES-1:0] pick_lane;
logic bank_clash;

always_comb begin
  bank_clash = 1'b0;
  for (int lane = 0; lane < LANES; lane++) begin
    pick_lane[lane] = lane_valid[lane] && lane_var[lane*VAR_W+:VAR_W] == pick;
    for (int other = 0; other < lane; other++) begin
      if (lane_valid[lane] && lane_valid[other] &&
          lane_var[lane*VAR_W+:BANK_W] == lane_var[other*VAR_W+:BANK_W]) begin
        bank_clash = 1'b1;
      end
    end
  end
end

// run of rows from row 0
// run_seen tells whether a row of the run before the last one held the pick.
logic run = 1'b0;
logic run_seen;
logic [ROW_W-1:0] run_row;

always_ff @(posedge clk) begin
  if (!shared_rst_n || !frozen) begin
    run <= 1'b0;
  end else if (sweep_read) begin
    run <= (sweep_row == 0 || (run && sweep_row == run_row + 1'b1)) && sweep_row < code_w;
    run_seen <= sweep_row != 0 && (run_seen || |pick_lane);
    run_row <= sweep_row;
  end
end

// commit of the cycle before
logic was_frozen = 1'b0;
logic [$bits(code_w)-1:0] was_w;
logic [$bits(code_n)-1:0] was_n;

always_ff @(posedge clk) begin
  was_frozen <= shared_rst_n && frozen;
  was_w <= code_w;
  was_n <= code_n;
end

wire code_first_ok = !(run && frozen) || run_seen || !(|(pick_lane & ~lane_first));
wire code_banks_ok = !(run && frozen) || !bank_clash;
wire code_held_ok = !was_frozen || (committed && code_w == was_w && code_n == was_n);
wire code_size_ok = !committed || (code_w != 0 && code_w <= W_MAX);
wire code_err_ok = code_state != CODE_FAILED || code_err != ERR_NONE;
