`include "chv_osd_formal_defs.vh"
`default_nettype none

module chv_osd_intake_formal (
    input logic clk,
    input logic rst_n,

    input logic [              63:0] s_axis_tdata,
    input logic [`CHV_OSD_TAG_W-1:0] s_axis_tuser,
    input logic                      s_axis_tlast,
    input logic                      s_axis_tvalid,

    input logic [     `CHV_OSD_N_W-1:0] code_n,
    input logic [     `CHV_OSD_M_W-1:0] code_m,
    input logic [                  1:0] table_state,
    input logic [   `CHV_OSD_ERR_W-1:0] table_error,
    input logic [`CHV_OSD_THRESH_W-1:0] set_threshold,
    input logic [ `CHV_OSD_LIMIT_W-1:0] set_col_limit,
    input logic [`CHV_OSD_LAMBDA_W-1:0] set_lambda,

    input logic                            sel_hard_rd_en,
    input logic [`CHV_OSD_HARD_WORD_W-1:0] sel_hard_rd_word,
    input logic                            out_hard_rd_en,
    input logic [`CHV_OSD_HARD_WORD_W-1:0] out_hard_rd_word,
    input logic                            soft_rd_en,
    input logic [`CHV_OSD_SOFT_WORD_W-1:0] soft_rd_word,

    input logic result_done,

    // picks the packet to follow, free in every cycle
    input logic watch_pick
);

  localparam TAG_W = `CHV_OSD_TAG_W;

  logic                                     s_axis_tready;
  logic                                     job_ready;
  logic                                     job_buffer;
  logic [                        TAG_W-1:0] job_tag;
  logic                                     job_rejected;
  logic [               `CHV_OSD_ERR_W-1:0] job_error;
  logic [            `CHV_OSD_THRESH_W-1:0] job_threshold;
  logic [             `CHV_OSD_LIMIT_W-1:0] job_col_limit;
  logic [            `CHV_OSD_LAMBDA_W-1:0] job_lambda;
  logic [               `CHV_OSD_M_MAX-1:0] job_synd;
  logic [`CHV_OSD_BINS*`CHV_OSD_HIST_W-1:0] job_hist;
  logic [                             63:0] hard_rd_data;
  logic [                             63:0] soft_rd_data;
  logic                                     block_busy;
  logic [                              1:0] buffers_used;
  logic                                     first_beat;
  logic                                     drained;

  chv_osd_intake dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axis_tdata    (s_axis_tdata),
      .s_axis_tuser    (s_axis_tuser),
      .s_axis_tlast    (s_axis_tlast),
      .s_axis_tvalid   (s_axis_tvalid),
      .s_axis_tready   (s_axis_tready),
      .code_n          (code_n),
      .code_m          (code_m),
      .table_state     (table_state),
      .table_error     (table_error),
      .set_threshold   (set_threshold),
      .set_col_limit   (set_col_limit),
      .set_lambda      (set_lambda),
      .job_ready       (job_ready),
      .job_buffer      (job_buffer),
      .job_tag         (job_tag),
      .job_rejected    (job_rejected),
      .job_error       (job_error),
      .job_threshold   (job_threshold),
      .job_col_limit   (job_col_limit),
      .job_lambda      (job_lambda),
      .job_synd        (job_synd),
      .job_hist        (job_hist),
      .sel_hard_rd_en  (sel_hard_rd_en),
      .sel_hard_rd_word(sel_hard_rd_word),
      .out_hard_rd_en  (out_hard_rd_en),
      .out_hard_rd_word(out_hard_rd_word),
      .hard_rd_data    (hard_rd_data),
      .soft_rd_en      (soft_rd_en),
      .soft_rd_word    (soft_rd_word),
      .soft_rd_data    (soft_rd_data),
      .result_done     (result_done),
      .block_busy      (block_busy),
      .buffers_used    (buffers_used),
      .first_beat      (first_beat),
      .drained         (drained)
  );

  // first cycle and previous inputs
  logic             first_cycle = 1'b1;
  logic             prev_rst_n;
  logic             prev_tvalid;
  logic             prev_tready;
  logic [     63:0] prev_tdata;
  logic [TAG_W-1:0] prev_tuser;
  logic             prev_tlast;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
    prev_rst_n  <= rst_n;
    prev_tvalid <= s_axis_tvalid;
    prev_tready <= s_axis_tready;
    prev_tdata  <= s_axis_tdata;
    prev_tuser  <= s_axis_tuser;
    prev_tlast  <= s_axis_tlast;
  end

  // stream source and core
  reset_first :
  assume property (@(posedge clk) !first_cycle || !rst_n);

  source_holds :
  assume property (@(posedge clk) first_cycle || !prev_rst_n || !rst_n || !prev_tvalid ||
      prev_tready || (s_axis_tvalid && s_axis_tdata == prev_tdata &&
      s_axis_tuser == prev_tuser && s_axis_tlast == prev_tlast));

  release_of_ready_head :
  assume property (@(posedge clk) !result_done || job_ready);

  // jobs in the block, counted at the ports
  logic [1:0] jobs;
  wire        accept = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs <= 2'd0;
    end else begin
      jobs <= jobs + {1'b0, first_beat} - {1'b0, result_done};
    end
  end

  // followed packet
  localparam [1:0] WATCH_IDLE = 2'd0;
  localparam [1:0] WATCH_QUEUED = 2'd1;
  localparam [1:0] WATCH_RELEASED = 2'd2;

  logic [      1:0] watch_state;
  logic             watch_buffer;
  logic [TAG_W-1:0] watch_tag;
  logic             watch_ahead;
  logic             watch_complete;
  logic             watch_refilled;
  logic             watch_behind;

  wire              watch_push = first_beat && watch_pick && (watch_state == WATCH_IDLE);
  wire              watch_release = result_done && (watch_state == WATCH_QUEUED) && !watch_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_state <= WATCH_IDLE;
      watch_refilled <= 1'b0;
    end else if (watch_push) begin
      watch_state    <= WATCH_QUEUED;
      watch_buffer   <= dut.fill_reg;
      watch_tag      <= s_axis_tuser;
      watch_ahead    <= (jobs - {1'b0, result_done}) != 2'd0;
      watch_behind   <= (jobs - {1'b0, result_done}) != 2'd0;
      watch_complete <= s_axis_tlast;
    end else if (watch_state == WATCH_QUEUED) begin
      if (watch_release) begin
        watch_state <= WATCH_RELEASED;
      end else if (result_done) begin
        watch_ahead <= 1'b0;
      end
      if (accept && s_axis_tlast) begin
        watch_complete <= 1'b1;
      end
    end else if (watch_state == WATCH_RELEASED) begin
      if (first_beat && dut.fill_reg == watch_buffer) begin
        watch_refilled <= 1'b1;
      end
    end
  end

  // buffer contents with a constant index
  wire [TAG_W-1:0] watch_buffer_tag = watch_buffer ? dut.tag_reg[1] : dut.tag_reg[0];
  wire watch_buffer_complete = watch_buffer ? dut.complete_reg[1] : dut.complete_reg[0];
  wire [1:0] used = dut.used_reg;
  wire at_boundary = (dut.state_reg == 2'd0);

  logic checking;
  logic queued;
  logic at_head;
  logic released;

  assign checking = !first_cycle && rst_n;
  assign queued = checking && (watch_state == WATCH_QUEUED);
  assign at_head = queued && !watch_ahead;
  assign released = checking && (watch_state == WATCH_RELEASED) && !watch_refilled;

  // occupancy
  jobs_in_buffers :
  assert property (@(posedge clk) !checking || {1'b0, jobs} == {1'b0, used[0]} + {1'b0, used[1]});

  at_most_two_jobs :
  assert property (@(posedge clk) !checking || jobs <= 2'd2);

  no_packet_when_full :
  assert property (@(posedge clk) !checking || !first_beat || jobs != 2'd2);

  packet_to_free_buffer :
  assert property (@(posedge clk) !checking || !first_beat || !used[dut.fill_reg]);

  fill_follows_head :
  assert property (@(posedge clk) !checking ||
      ((dut.fill_reg == dut.head_reg) == (used[0] == used[1])));

  single_job_at_head :
  assert property (@(posedge clk) !checking || used != 2'b01 && used != 2'b10 ||
      used[dut.head_reg]);

  complete_buffers_used :
  assert property (@(posedge clk) !checking || (dut.complete_reg & ~used) == 2'b00);

  packet_in_used_buffer :
  assert property (@(posedge clk) !checking || at_boundary || (used[dut.packet_buf_reg] &&
      !dut.complete_reg[dut.packet_buf_reg]));

  // followed job held in its buffer
  watch_in_block :
  assert property (@(posedge clk) !queued || (used[watch_buffer] && jobs > {1'b0, watch_ahead}));

  watch_not_overwritten :
  assert property (@(posedge clk) !queued || !first_beat || dut.fill_reg != watch_buffer);

  watch_tag_kept :
  assert property (@(posedge clk) !queued || watch_buffer_tag == watch_tag);

  watch_complete_flag :
  assert property (@(posedge clk) !queued || watch_complete == watch_buffer_complete);

  watch_packet_open :
  assert property (@(posedge clk) !queued || watch_complete ||
      (!at_boundary && dut.packet_buf_reg == watch_buffer));

  // arrival order at the head
  older_jobs_first :
  assert property (@(posedge clk) !queued || !watch_ahead || job_buffer != watch_buffer);

  watch_presented :
  assert property (@(posedge clk) !at_head || (job_buffer == watch_buffer && job_tag == watch_tag));

  ready_after_last_beat :
  assert property (@(posedge clk) !at_head || !job_ready || watch_complete);

  complete_job_ready :
  assert property (@(posedge clk) !at_head || !watch_complete || job_ready);

  // released exactly once
  released_buffer_free :
  assert property (@(posedge clk) !released || !used[watch_buffer]);

  released_not_presented :
  assert property (@(posedge clk) !released || !job_ready || job_buffer != watch_buffer);

  // reachability
  watch_behind_released_cover :
  cover property (@(posedge clk) checking && watch_release && watch_behind);

  both_buffers_ready_cover :
  cover property (@(posedge clk) checking && dut.complete_reg == 2'b11);

  watch_refilled_cover :
  cover property (@(posedge clk) checking && watch_refilled && job_ready &&
      job_buffer == watch_buffer);

endmodule

`default_nettype wire
