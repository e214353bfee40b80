// jobs active in every cycle since one in which the code was committed
logic anchor_before = 1'b0;
wire anchor = regs_jobs_active && (anchor_before || regs_code_state == CODE_COMMITTED);

always_ff @(posedge clk) anchor_before <= shared_rst_n && anchor;

wire regs_commit_ok = !regs_commit_req || !regs_jobs_active;
wire regs_active_ok = (!regs_run_active || regs_jobs_active) &&
    (!regs_jobq_valid || regs_jobs_active);
wire regs_job_ok = !regs_jobq_valid || regs_head_err != ERR_NONE || anchor;
