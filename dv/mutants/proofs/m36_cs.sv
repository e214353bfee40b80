  // consistent eliminations not yet answered by a done pulse, cleared by an abort
  localparam [1:0] CONSISTENT = 2'd0;

  wire start = in_elim_done && in_elim_outcome == CONSISTENT;
  logic [1:0] credit = 2'd0;

  always_ff @(posedge clk) begin
    if (!shared_rst_n || in_core_abort) begin
      credit <= 2'd0;
    end else if (start && !mutant_cs_done) begin
      credit <= (credit == 2'd3) ? credit : credit + 2'd1;
    end else if (mutant_cs_done && !start && credit != 2'd0) begin
      credit <= credit - 2'd1;
    end
  end

  always_comb begin
    if (reset_done) assert (!mutant_cs_done || credit != 2'd0);
  end
