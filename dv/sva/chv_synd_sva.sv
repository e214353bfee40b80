`default_nettype none

module chv_synd_sva #(
    parameter N_W = 13
) (
    input wire logic clk,
    input wire logic rst_n,

    input wire logic [63:0] s_axis_tdata,
    input wire logic [23:0] s_axis_tuser,
    input wire logic        s_axis_tlast,
    input wire logic        s_axis_tvalid,
    input wire logic        s_axis_tready,

    input wire logic [63:0] m_axis_tdata,
    input wire logic [ 7:0] m_axis_tuser,
    input wire logic        m_axis_tlast,
    input wire logic        m_axis_tvalid,
    input wire logic        m_axis_tready,

    input wire logic [N_W-1:0] code_n,
    input wire logic           stray_pulse,
    input wire logic           job_start,
    input wire logic           head_synd_ready,
    input wire logic [    7:0] head_synd_err,
    input wire logic           head_synd_buf,
    input wire logic           job_synd_buf,
    input wire logic           synd_release,

    input wire logic pa_valid,
    input wire logic pa_last_row,
    input wire logic sum_valid,

    input wire logic res_valid,
    input wire logic res_corr,
    input wire logic result_busy,
    input wire logic result_done,

    input wire logic [1:0] buf_busy,
    input wire logic       buf_write,
    input wire logic       buf_write_sel
);
  // checks that look back a cycle start two edges after reset release, since
  // rst_n may rise on a clock edge and the past sample would predate the reset
  logic reset_settled = 1'b0;
  logic reset_released = 1'b0;
  always @(posedge clk) begin
    reset_released <= rst_n;
    reset_settled  <= reset_released && rst_n;
  end

  default clocking cb @(posedge clk);
  endclocking

  wire  s_hs = s_axis_tvalid && s_axis_tready;
  wire  m_hs = m_axis_tvalid && m_axis_tready;

  // packet boundaries and ownership seen from outside
  logic s_first;
  logic run_owned;
  logic run_buf;
  int   m_beats;
  int   m_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_first    <= 1'b1;
      run_owned  <= 1'b0;
      run_buf    <= 1'b0;
      m_beats    <= 0;
      m_expected <= 0;
    end else begin
      if (s_hs) begin
        s_first <= s_axis_tlast;
      end

      if (job_start) begin
        run_owned <= head_synd_ready && !synd_release;
        run_buf   <= head_synd_buf;
      end else if (synd_release) begin
        run_owned <= 1'b0;
      end

      if (res_valid) begin
        m_beats    <= 0;
        m_expected <= (res_corr && code_n != 0) ? 2 + (code_n + 63) / 64 : 2;
      end else if (m_hs) begin
        m_beats <= m_beats + 1;
      end
    end
  end

  // reset
  ready_low_after_reset :
  assert property ($past(!rst_n) |-> !s_axis_tready && !m_axis_tvalid);

  // s_axis source rules
  s_axis_payload_held :
  assert property (disable iff (!rst_n || !reset_settled)
    s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ) && $stable(
      s_axis_tlast
  ));

  s_axis_ready_needs_free_buffer :
  assert property (disable iff (!rst_n) s_first && s_axis_tready |-> buf_busy != 2'b11);

  stray_one_per_packet :
  assert property (disable iff (!rst_n || !reset_settled) stray_pulse |-> $past(s_first && s_hs));

  // m_axis
  m_axis_payload_held :
  assert property (disable iff (!rst_n || !reset_settled)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  m_axis_no_gap :
  assert property (disable iff (!rst_n || !reset_settled) m_hs && !m_axis_tlast |=> m_axis_tvalid && $stable(
      m_axis_tuser
  ));

  m_axis_tag_in_header :
  assert property (disable iff (!rst_n) m_axis_tvalid |-> m_axis_tuser == m_axis_tdata[7:0] ||
      m_beats != 0);

  m_axis_packet_length :
  assert property (disable iff (!rst_n) m_hs && m_axis_tlast |-> m_beats + 1 == m_expected);

  m_axis_last_ends :
  assert property (disable iff (!rst_n || !reset_settled) m_hs && m_axis_tlast |=> !m_axis_tvalid);

  handover_starts_packet :
  assert property (disable iff (!rst_n || !reset_settled) res_valid |=> m_axis_tvalid && result_busy);

  // chv_bt offers a result without a ready, so the formatter must be free
  no_handover_while_busy :
  assert property (disable iff (!rst_n) res_valid |-> !result_busy);

  done_after_last_beat :
  assert property (disable iff (!rst_n || !reset_settled) m_hs && m_axis_tlast |=> result_done);

  done_one_per_packet :
  assert property (disable iff (!rst_n || !reset_settled) result_done |-> $past(
      m_hs && m_axis_tlast
  ));

  // sweep summary
  summary_after_last_row :
  assert property (disable iff (!rst_n || !reset_settled) pa_valid && pa_last_row |=> sum_valid);

  summary_one_per_sweep :
  assert property (disable iff (!rst_n || !reset_settled) sum_valid |-> $past(
      pa_valid && pa_last_row
  ));

  // buffer ownership
  head_status_exclusive :
  assert property (disable iff (!rst_n) head_synd_ready |-> head_synd_err == 8'h00);

  head_buffer_not_written :
  assert property (disable iff (!rst_n)
    head_synd_ready && buf_write |-> buf_write_sel != head_synd_buf);

  run_buffer_not_written :
  assert property (disable iff (!rst_n) run_owned && buf_write |-> buf_write_sel != run_buf);

  run_buffer_gathered :
  assert property (disable iff (!rst_n) run_owned |-> job_synd_buf == run_buf);

  written_buffer_owned :
  assert property (disable iff (!rst_n || !reset_settled) buf_write && !s_axis_tlast |=> buf_busy[$past(
      buf_write_sel
  )]);

endmodule

bind chv_synd chv_synd_sva #(
    .N_W(N_W)
) u_synd_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tuser   (s_axis_tuser),
    .s_axis_tlast   (s_axis_tlast),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tuser   (m_axis_tuser),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .code_n         (code_n),
    .stray_pulse    (stray_pulse),
    .job_start      (job_start),
    .head_synd_ready(head_synd_ready),
    .head_synd_err  (head_synd_err),
    .head_synd_buf  (head_synd_buf),
    .job_synd_buf   (job_synd_buf),
    .synd_release   (synd_release),
    .pa_valid       (pa_valid),
    .pa_last_row    (pa_last_row),
    .sum_valid      (sum_valid),
    .res_valid      (res_valid),
    .res_corr       (res_corr),
    .result_busy    (result_busy),
    .result_done    (result_done),
    .buf_busy       (u_intake.buf_busy),
    .buf_write      (u_intake.beat_write),
    .buf_write_sel  (u_intake.beat_buf)
);

`default_nettype wire
