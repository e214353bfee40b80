  localparam [2:0] SEL_PASS = 3'd3;

  // place_valid_reg holds the faulty value in the cycle after a reset, take or abort,
  // and build_start_reg the value taken from it in the cycle after that
  logic planted = 1'b0;
  logic carried = 1'b0;

  always_ff @(posedge clk) begin
    planted <= !shared_rst_n || mutant_job_take || mutant_core_abort;
    carried <= planted;
  end

  always_comb begin
    if (reset_done) assert (!((planted || carried) && mutant_state_reg == SEL_PASS));
  end
