  `default_nettype none

  `include "m30_codes.svh"

  // job queue
  wire [$bits(in_code_state)-1:0] regs_code_state = in_code_state;
  wire [$bits(in_code_err)-1:0] regs_code_err = in_code_err;
  wire regs_run_active = in_run_active;
  wire regs_jobs_active = mutant_jobs_active;
  wire regs_commit_req = mutant_commit_req;
  wire regs_jobq_valid = mutant_jobq_valid;
  wire [$bits(mutant_jobq_head_err)-1:0] regs_head_err = mutant_jobq_head_err;

  `include "m30_regs_monitor.svh"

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
