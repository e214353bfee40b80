  localparam [1:0] IN_BOUNDARY = 2'd0;
  localparam [2:0] SEL_IDLE = 3'd0;
  localparam [2:0] SEL_HOLD = 3'd4;
  localparam [2:0] OUT_IDLE = 3'd0;
  localparam [2:0] OUT_CORR = 3'd4;
  localparam [2:0] OUT_SEND = 3'd5;
  localparam [1:0] CONSISTENT = 2'd0;

  // buffers whose tag was written by a first beat since the reset
  logic [1:0] written = 2'b00;

  always_ff @(posedge clk) begin
    if (!shared_rst_n) begin
      written <= 2'b00;
    end else if (mutant_first_beat) begin
      written[mutant_u_intake_fill_reg] <= 1'b1;
    end
  end

  // starts not yet answered by a done pulse, counted as in the elim and cs steps
  wire elim_start = mutant_u_elim__build_start;
  wire cs_start = in_u_elim__elim_done && in_u_elim__elim_outcome == CONSISTENT;
  logic [1:0] elim_credit = 2'd0;
  logic [1:0] cs_credit = 2'd0;

  always_ff @(posedge clk) begin
    if (!shared_rst_n || (mutant_u_elim__core_abort && !elim_start)) begin
      elim_credit <= 2'd0;
    end else if (elim_start && !in_u_elim__elim_done) begin
      elim_credit <= (elim_credit == 2'd3) ? elim_credit : elim_credit + 2'd1;
    end else if (in_u_elim__elim_done && !elim_start && elim_credit != 2'd0) begin
      elim_credit <= elim_credit - 2'd1;
    end
    if (!shared_rst_n || mutant_u_cs__core_abort) begin
      cs_credit <= 2'd0;
    end else if (cs_start && !in_u_cs__cs_done) begin
      cs_credit <= (cs_credit == 2'd3) ? cs_credit : cs_credit + 2'd1;
    end else if (in_u_cs__cs_done && !cs_start && cs_credit != 2'd0) begin
      cs_credit <= cs_credit - 2'd1;
    end
  end

  // unit states
  wire head = mutant_job_buffer;
  wire fill = mutant_u_intake_fill_reg;
  wire [1:0] used = mutant_u_intake_used_reg;
  wire [1:0] complete = mutant_u_intake_complete_reg;
  wire packet_buf = mutant_u_intake_packet_buf_reg;
  wire in_packet = mutant_u_intake_state_reg != IN_BOUNDARY;
  wire [2:0] select_state = mutant_u_select_state_reg;
  wire [2:0] out_state = mutant_u_out_state_reg;
  wire sending = out_state == OUT_CORR || out_state == OUT_SEND;
  wire [1:0] queue_count = mutant_u_out_queue_count_reg;
  wire queue_rd = mutant_u_out_queue_rd_reg;
  wire queue_wr = mutant_u_out_queue_wr_reg;
  wire [1:0] queue_last = {mutant_u_out_queue_last_reg_1_, mutant_u_out_queue_last_reg_0_};
  wire reads = mutant_u_out_rd_wait_reg || mutant_u_out_rd_left_reg;

  always_comb begin
    if (reset_done) begin
      assume (!in_u_elim__elim_done || elim_credit != 2'd0);
      assume (!in_u_cs__cs_done || cs_credit != 2'd0);

      // job buffers in arrival order from the head
      assert (used == 2'b00 || used == 2'b11 ? fill == head : used[head] && fill != head);
      assert (!complete[0] || used[0]);
      assert (!complete[1] || used[1]);
      assert (!used[0] || written[0]);
      assert (!used[1] || written[1]);
      assert (!in_packet || (used[packet_buf] && !complete[packet_buf] && fill != packet_buf));
      assert (in_packet || used != 2'b11 || !mutant_s_axis_tready);

      // a job in the core holds the head buffer
      assert (select_state <= SEL_HOLD && out_state <= OUT_SEND);
      assert (select_state == SEL_IDLE || complete[head]);
      assert (out_state == OUT_IDLE || select_state == SEL_HOLD);
      assert (!mutant_u_select_live_reg || (select_state != SEL_IDLE && !sending));
      assert (!mutant_result_done || sending);

      // elimination and search run inside a job
      assert (elim_credit <= 2'd1 && cs_credit <= 2'd1);
      assert (elim_credit == 2'd0 || (select_state == SEL_HOLD && out_state == OUT_IDLE));
      assert (cs_credit == 2'd0 || (select_state == SEL_HOLD && out_state == OUT_IDLE && elim_credit == 2'd0));

      // the last beat of a result is its final one
      assert (sending || (!mutant_m_axis_tvalid && queue_count == 2'd0 && !reads));
      assert (!(mutant_m_axis_tvalid && mutant_m_axis_tlast) || (queue_count == 2'd0 && !reads));
      assert (queue_wr == (queue_rd ^ queue_count[0]) && queue_count != 2'd3);
      assert (queue_count == 2'd0 || !queue_last[queue_rd] || (queue_count == 2'd1 && !reads));
      assert (queue_count != 2'd2 || !queue_last[!queue_rd] || !reads);
      assert (!(mutant_u_out_rd_wait_reg && mutant_u_out_rd_wait_last_reg) || !mutant_u_out_rd_left_reg);

      // the tag is read only for a written buffer
      assert (!mutant_header_load || written[head]);
    end
  end
