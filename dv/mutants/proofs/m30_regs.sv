  `default_nettype none

  // The codes are copied from chv_defs.vh, because the harness is read without the RTL's
  // include path.
  localparam [1:0] CODE_COMMITTED = 2'd2;
  localparam [1:0] CODE_FAILED = 2'd3;
  localparam [7:0] ERR_NONE = 8'h00;

  // job queue
  wire [$bits(in_code_state)-1:0] regs_code_state = in_code_state;
  wire [$bits(in_code_err)-1:0] regs_code_err = in_code_err;
  wire regs_run_active = in_run_active;
  wire regs_jobs_active = mutant_jobs_active;
  wire regs_commit_req = mutant_commit_req;
  wire regs_jobq_valid = mutant_jobq_valid;
  wire [$bits(mutant_jobq_head_err)-1:0] regs_head_err = mutant_jobq_head_err;

  // jobs active in every cycle since one in which the code was committed
  logic anchor_before = 1'b0;
  wire anchor = regs_jobs_active && (anchor_before || regs_code_state == CODE_COMMITTED);

  always_ff @(posedge clk) anchor_before <= shared_rst_n && anchor;

  wire regs_commit_ok = !regs_commit_req || !regs_jobs_active;
  wire regs_active_ok = (!regs_run_active || regs_jobs_active) &&
      (!regs_jobq_valid || regs_jobs_active);
  wire regs_job_ok = !regs_jobq_valid || regs_head_err != ERR_NONE || anchor;

  always_comb begin
    if (reset_done) begin
      // a failed code reports its fault, as the code step asserts
      assume (regs_code_state != CODE_FAILED || regs_code_err != ERR_NONE);
      assert (regs_commit_ok);
      assert (regs_active_ok);
      assert (regs_job_ok);
    end
  end

  `default_nettype wire
