  // build starts not yet answered by a done pulse, cleared by an abort
  // A start in the cycle of an abort keeps its credit, because the unit ignores an abort while
  // it clears the check-to-row map.
  logic [1:0] credit = 2'd0;

  always_ff @(posedge clk) begin
    if (!shared_rst_n || (in_core_abort && !in_build_start)) begin
      credit <= 2'd0;
    end else if (in_build_start && !mutant_elim_done) begin
      credit <= (credit == 2'd3) ? credit : credit + 2'd1;
    end else if (mutant_elim_done && !in_build_start && credit != 2'd0) begin
      credit <= credit - 2'd1;
    end
  end

  always_comb begin
    if (reset_done) assert (!mutant_elim_done || credit != 2'd0);
  end
