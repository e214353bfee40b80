  // local_valid_reg holds the faulty value in the cycle after a reset, take or abort
  logic planted = 1'b0;

  always_ff @(posedge clk) planted <= !shared_rst_n || mutant_job_take || mutant_core_abort;

  always_comb begin
    if (reset_done) assert (!(planted && mutant_in_prefix));
  end
