`default_nettype none
`include "chv_osd_defs.vh"

module chv_osd_out_sva (
    input wire clk,
    input wire rst_n,

    input wire [                 63:0] m_axis_tdata,
    input wire [   `CHV_OSD_TAG_W-1:0] m_axis_tuser,
    input wire                         m_axis_tlast,
    input wire                         m_axis_tvalid,
    input wire                         m_axis_tready,
    input wire                         job_take,
    input wire                         reject_start,
    input wire                         core_abort,
    input wire                         cs_done,
    input wire                         elim_done,
    input wire [   `CHV_OSD_TAG_W-1:0] job_tag,
    input wire [                 15:0] ptr_rd_start,
    input wire [                 15:0] ptr_rd_end,
    input wire [     `CHV_OSD_N_W-1:0] code_n,
    input wire                         header_load,
    input wire                         result_done,
    input wire                         result_busy,
    input wire [`CHV_OSD_STATUS_W-1:0] result_status,
    input wire                         final_rotate,
    input wire                         out_ptr_rd_en,
    input wire                         out_chk_rd_en,
    input wire                         out_hard_rd_en,
    input wire [                  3:0] res_toggle_valid,
    input wire [     `CHV_OSD_C_W-1:0] rot_count_reg,
    input wire [                  4:0] col_count_reg,
    input wire                         xtest_valid_reg,
    input wire [                  1:0] queue_count_reg,
    input wire                         rd_wait_reg,
    input wire                         clr_state_reg,
    input wire [                  2:0] state_reg
);

  localparam C_MAX = `CHV_OSD_C_MAX;
  localparam FIFO_DEPTH = 16;
  localparam [2:0] OUT_XPASS = 3'd1;

  default clocking cb @(posedge clk);
  endclocking

  // the reset is sampled like the design's flops see it. The testbench moves rst_n
  // right after an edge, so its current value would end checks one edge early and
  // let an attempt at the release edge carry a cut packet into cycle 0.
  default disable iff (!$sampled(rst_n));

  // checks that start after cycle 0
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  wire m_hs = m_axis_tvalid && m_axis_tready;

  // job and packet tracking
  logic owned;
  logic loaded;
  int beats;
  int expected;

  wire [`CHV_OSD_N_W-1:0] words = (code_n + 63) >> 6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned    <= 1'b0;
      loaded   <= 1'b0;
      beats    <= 0;
      expected <= 0;
    end else begin
      if (job_take) begin
        owned  <= 1'b1;
        loaded <= 1'b0;
      end else if (result_done) begin
        owned <= 1'b0;
      end
      if (header_load) begin
        loaded <= 1'b1;
      end
      if (m_hs) begin
        beats <= m_axis_tlast ? 0 : beats + 1;
        if (beats == 0) begin
          expected <= m_axis_tdata[`CHV_OSD_RES0_CORR] ? 2 + int'(words) : 2;
        end
      end
    end
  end

  // reset and cycle 0
  valid_low_out_of_reset :
  assert property (disable iff (1'b0) $past(!rst_n) |-> !m_axis_tvalid);

  // m_axis rules
  payload_held :
  assert property (settled && m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  tag_on_every_beat :
  assert property (settled && m_hs && !m_axis_tlast |=> $stable(m_axis_tuser));

  tag_in_header :
  assert property (m_axis_tvalid && beats == 0 |->
      m_axis_tuser == m_axis_tdata[`CHV_OSD_RES0_TAG_LSB+:`CHV_OSD_TAG_W]);

  header_not_last :
  assert property (m_axis_tvalid && beats == 0 |-> !m_axis_tlast);

  packet_length :
  assert property (m_hs && m_axis_tlast |-> beats + 1 == expected);

  correction_pad_zero :
  assert property (m_axis_tvalid && beats >= 2 && m_axis_tlast && code_n[5:0] != 6'd0 |->
      (m_axis_tdata >> code_n[5:0]) == 64'd0);

  // one header and one result per take
  header_once_per_take :
  assert property (header_load |-> (owned && !loaded) || job_take);

  header_before_result :
  assert property (result_done |-> owned && loaded);

  take_after_result :
  assert property (job_take |-> !owned);

  header_with_idle_port :
  assert property (header_load |-> !m_axis_tvalid || !settled);

  busy_after_header :
  assert property (settled && header_load |=> result_busy);

  busy_until_done :
  assert property (settled && result_busy && !result_done |=> result_busy);

  idle_after_done :
  assert property (settled && result_done |=> !result_busy && !m_axis_tvalid);

  done_on_last_beat :
  assert property (result_done == (m_hs && m_axis_tlast));

  abort_wins :
  assert property (settled && core_abort |=> result_status == `CHV_OSD_ST_ABORTED);

  reject_header :
  assert property (settled && reject_start && !core_abort |=> result_status == `CHV_OSD_ST_REJECTED);

  // the residual walk reads every hard-decision word, so the bitmap clear started at the take
  // is over before the elimination can end
  clear_over_at_elim_done :
  assert property (elim_done |-> clr_state_reg == 1'b0);

  code_held_during_job :
  assert property (settled && owned && !job_take |-> $stable(code_n));

  // tag of the job taken
  logic [`CHV_OSD_TAG_W-1:0] taken_tag;

  always_ff @(posedge clk) begin
    if (job_take) begin
      taken_tag <= job_tag;
    end
  end

  tag_of_taken_job :
  assert property (settled && m_axis_tvalid |-> m_axis_tuser == taken_tag);

  // phase bounds, each cycle with a beat held back left out
  wire stall = m_axis_tvalid && !m_axis_tready;
  wire [15:0] ptr_weight = ptr_rd_end - ptr_rd_start;
  wire [15:0] ptr_words = (ptr_weight == 16'd0) ? 16'd0 :
      ((ptr_rd_end - 16'd1) >> 2) - (ptr_rd_start >> 2) + 16'd1;

  logic ptr_arrival;
  logic final_run;
  int final_cycles;
  int final_budget;
  int result_cycles;
  int abort_cycles;
  int reject_cycles;
  logic aborted;
  logic rejected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_arrival <= 1'b0;
      final_run   <= 1'b0;
      aborted     <= 1'b0;
      rejected    <= 1'b0;
    end else begin
      ptr_arrival <= out_ptr_rd_en;

      // an abort in the cycle of cs_done loads the aborted header, so no final check starts
      if (cs_done && !core_abort) begin
        final_run    <= 1'b1;
        final_cycles <= 0;
        final_budget <= C_MAX + 16;
      end else if (header_load || core_abort) begin
        final_run <= 1'b0;
      end else if (final_run) begin
        final_cycles <= final_cycles + 1;
        if (ptr_arrival) begin
          final_budget <= final_budget + int'(ptr_words) + 2;
        end
      end
      if (header_load) begin
        result_cycles <= 1;
      end else if (!stall) begin
        result_cycles <= result_cycles + 1;
      end
      if (core_abort) begin
        aborted <= 1'b1;
        abort_cycles <= 0;
      end else if (!stall) begin
        abort_cycles <= abort_cycles + 1;
      end
      if (reject_start) begin
        rejected <= 1'b1;
        reject_cycles <= 0;
      end else if (!stall) begin
        reject_cycles <= reject_cycles + 1;
      end
      if (result_done || job_take) begin
        aborted  <= core_abort;
        rejected <= reject_start;
      end
    end
  end

  final_check_bound :
  assert property (final_run && header_load && !core_abort |->
      final_cycles <= final_budget + (ptr_arrival ? int'(ptr_words) + 2 : 0));

  result_bound :
  assert property (result_busy |-> result_cycles + 1 <= int'(words) + `CHV_OSD_BOUND_RESULT);

  abort_bound :
  assert property (settled && owned && aborted |-> abort_cycles + 1 <= `CHV_OSD_BOUND_ABORT);

  rejected_bound :
  assert property (settled && owned && rejected |-> reject_cycles + 1 <= `CHV_OSD_BOUND_REJECTED);

  // x pass, column fifo and output buffer
  rotations_bounded :
  assert property (rot_count_reg <= C_MAX);

  rotate_in_xpass :
  assert property (final_rotate |-> state_reg == OUT_XPASS);

  column_fifo_bounded :
  assert property (col_count_reg + xtest_valid_reg <= FIFO_DEPTH);

  output_buffer_bounded :
  assert property (queue_count_reg + rd_wait_reg <= 2'd2);

  table_reads_in_xpass :
  assert property (out_ptr_rd_en || out_chk_rd_en || |res_toggle_valid |-> state_reg == OUT_XPASS);

  bitmap_clear_before_xpass :
  assert property (state_reg == OUT_XPASS |-> clr_state_reg == 1'b0);

  hard_reads_with_result :
  assert property (out_hard_rd_en |-> header_load || result_busy);

endmodule

`default_nettype wire
