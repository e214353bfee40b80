  `default_nettype none

  // a trial starts only in the launch state of the run controller
  always_comb begin
    if (reset_done) assert (!mutant_trial_go || in_launch);
  end

  `default_nettype wire
