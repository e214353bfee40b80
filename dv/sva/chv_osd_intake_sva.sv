`default_nettype none
`include "chv_osd_defs.vh"

module chv_osd_intake_sva (
    input wire clk,
    input wire rst_n,

    input wire [              63:0] s_axis_tdata,
    input wire [`CHV_OSD_TAG_W-1:0] s_axis_tuser,
    input wire                      s_axis_tlast,
    input wire                      s_axis_tvalid,
    input wire                      s_axis_tready,
    input wire                      result_done,
    input wire                      job_ready,
    input wire                      job_buffer,
    input wire [`CHV_OSD_TAG_W-1:0] job_tag,
    input wire                      job_rejected,
    input wire [`CHV_OSD_ERR_W-1:0] job_error,
    input wire [`CHV_OSD_M_MAX-1:0] job_synd,
    input wire                      block_busy,
    input wire [               1:0] buffers_used,
    input wire                      first_beat,
    input wire                      drained,
    input wire                      sel_hard_rd_en,
    input wire [`CHV_OSD_HARD_WORD_W-1:0] sel_hard_rd_word,
    input wire [                    63:0] hard_rd_data,
    input wire [      `CHV_OSD_N_W-1:0] code_n,
    input wire                      out_hard_rd_en,
    input wire [               1:0] used_reg,
    input wire [               1:0] complete_reg,
    input wire                      fill_reg,
    input wire                      head_reg,
    input wire [               1:0] state_reg,
    input wire                      beat_buf,
    input wire                      synd_write,
    input wire                      soft_write,
    input wire                      hist_count_valid_reg,
    input wire                      hist_count_buf_reg
);

  localparam [1:0] IN_BOUNDARY = 2'd0;

  default clocking cb @(posedge clk);
  endclocking

  // the reset is sampled like the design's flops see it. The testbench moves rst_n
  // right after an edge, so its current value would end checks one edge early and
  // let an attempt at the release edge carry old state into cycle 0.
  default disable iff (!$sampled(rst_n));

  // checks that start after cycle 0
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  wire s_hs = s_axis_tvalid && s_axis_tready;
  wire at_boundary = (state_reg == IN_BOUNDARY);

  // jobs in the block, counted from outside
  int  jobs_in;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_in <= 0;
    end else begin
      jobs_in <= jobs_in + int'(first_beat) - int'(result_done);
    end
  end

  // reset and cycle 0
  ready_low_out_of_reset :
  assert property (disable iff (1'b0) $past(!rst_n) |-> !s_axis_tready);

  // s_axis rules
  source_holds_payload :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ) && $stable(
      s_axis_tlast
  ));

  ready_within_packet :
  assert property (s_hs && !s_axis_tlast |=> s_axis_tready);

  ready_low_only_when_full :
  assert property (settled && at_boundary && !s_axis_tready |-> used_reg == 2'b11);

  ready_needs_free_buffer :
  assert property (at_boundary && s_axis_tready |-> used_reg != 2'b11);

  first_beat_at_boundary :
  assert property (first_beat == (s_hs && at_boundary));

  drained_on_last_beat :
  assert property (drained |-> s_hs && s_axis_tlast);

  // occupancy and order
  jobs_match_buffers :
  assert property (settled |-> jobs_in == $countones(used_reg));

  status_counts_buffers :
  assert property (int'(buffers_used) == $countones(used_reg) + int'(first_beat));

  busy_with_any_buffer :
  assert property (block_busy == (used_reg != 2'b00 || first_beat));

  complete_buffers_used :
  assert property ((complete_reg & ~used_reg) == 2'b00);

  fill_follows_head :
  assert property ((fill_reg == head_reg) == ($countones(used_reg) != 1));

  single_job_is_head :
  assert property ($countones(used_reg) == 1 |-> used_reg[head_reg]);

  release_of_complete_head :
  assert property (result_done |-> job_ready);

  head_buffer_reported :
  assert property (job_buffer == head_reg);

  // the head job is never written while the core may read it
  head_not_written :
  assert property ((synd_write || soft_write) && job_ready |-> beat_buf != head_reg);

  head_fields_stable :
  assert property (job_ready && !result_done |=> $stable(
      job_tag
  ) && $stable(
      job_rejected
  ) && $stable(
      job_error
  ) && $stable(
      job_synd
  ));

  histogram_done_by_take :
  assert property (settled && hist_count_valid_reg && hist_count_buf_reg == head_reg && job_ready |->
      $past(
      s_hs && s_axis_tlast, 1
  ) || $past(
      s_hs && s_axis_tlast, 2
  ));

  // arrival order, oldest first
  typedef struct packed {
    logic                      buffer;
    logic                      complete;
    logic [`CHV_OSD_TAG_W-1:0] tag;
  } arrival_t;

  arrival_t oldest;
  arrival_t newer;
  arrival_t oldest_next;
  arrival_t newer_next;
  logic [1:0] arrivals;
  logic [1:0] arrivals_next;

  always_comb begin
    oldest_next = oldest;
    newer_next = newer;
    arrivals_next = arrivals;
    if (s_hs && s_axis_tlast && !first_beat) begin
      if (arrivals == 2'd2) begin
        newer_next.complete = 1'b1;
      end else begin
        oldest_next.complete = 1'b1;
      end
    end
    if (result_done && arrivals_next != 2'd0) begin
      oldest_next = newer_next;
      arrivals_next = arrivals_next - 2'd1;
    end
    if (first_beat) begin
      if (arrivals_next == 2'd0) begin
        oldest_next = '{fill_reg, s_axis_tlast, s_axis_tuser};
      end else begin
        newer_next = '{fill_reg, s_axis_tlast, s_axis_tuser};
      end
      arrivals_next = arrivals_next + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrivals <= 2'd0;
    end else begin
      arrivals <= arrivals_next;
      oldest   <= oldest_next;
      newer    <= newer_next;
    end
  end

  wire any_arrival = (arrivals != 2'd0);

  jobs_in_arrival_order :
  assert property (settled |-> int'(arrivals) == $countones(used_reg));

  packet_to_free_buffer :
  assert property (first_beat |-> !used_reg[fill_reg]);

  oldest_at_head :
  assert property (settled && any_arrival |-> job_buffer == oldest.buffer && job_tag == oldest.tag);

  oldest_ready_when_complete :
  assert property (settled && any_arrival |-> job_ready == oldest.complete);

  // hard-decision readers
  one_hard_reader :
  assert property (!(sel_hard_rd_en && out_hard_rd_en));

  // the walk finds no set bit at or above N
  logic sel_read;
  logic [`CHV_OSD_HARD_WORD_W-1:0] sel_word;
  logic [63:0] pad_bits;

  always_ff @(posedge clk) begin
    sel_read <= sel_hard_rd_en;
    sel_word <= sel_hard_rd_word;
  end

  always_comb begin
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      pad_bits[bit_index] = 32'(sel_word) * 64 + bit_index >= 32'(code_n);
    end
  end

  hard_pad_bits_zero :
  assert property (settled && sel_read |-> (hard_rd_data & pad_bits) == 64'd0);

endmodule

`default_nettype wire
