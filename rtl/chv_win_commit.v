`include "chv_win_defs.vh"

module chv_win_commit (
    input wire clk,
    input wire rst_n,

    input wire [`CHV_WIN_N_W-1:0] cfg_n,
    input wire                    stream_start,

    input  wire                             cmt_req,
    input  wire                             cmt_header_only,
    input  wire                             cmt_corrected,
    input  wire [       `CHV_WIN_TAG_W-1:0] cmt_tag,
    input  wire [`CHV_WIN_RES_STATUS_W-1:0] cmt_status,
    input  wire [     `CHV_WIN_CAUSE_W-1:0] cmt_cause,
    input  wire                             cmt_bad,
    input  wire                             cmt_final,
    input  wire                             cmt_stop,
    input  wire [       `CHV_WIN_ERR_W-1:0] cmt_err,
    input  wire [      `CHV_WIN_ITER_W-1:0] cmt_iter,
    input  wire [    `CHV_WIN_TRIALS_W-1:0] cmt_trials,
    input  wire [     `CHV_WIN_ROUND_W-1:0] cmt_round,
    input  wire [         `CHV_WIN_W_W-1:0] cmt_count,
    input  wire [    `CHV_WIN_BEST_U_W-1:0] cmt_best_u,
    output wire                             cmt_done,
    output wire                             cmt_failed,
    output wire                             cmt_final_sent,

    input  wire                            ref_load,
    input  wire [`CHV_WIN_M_ROUND_MAX-1:0] boundary,
    /* verilator lint_off SYMRSVDWORD */
    output wire [`CHV_WIN_M_ROUND_MAX-1:0] reference,
    /* verilator lint_on SYMRSVDWORD */

    input wire                        update_toggle,
    input wire [`CHV_WIN_QUBIT_W-1:0] update_index,

    input  wire [`CHV_WIN_FRAME_WORD_W-1:0] frame_word_index,
    output wire [                     31:0] frame_word,

    output wire [63:0] m_axis_commit_tdata,
    output wire        m_axis_commit_tlast,
    output wire        m_axis_commit_tvalid,
    input  wire        m_axis_commit_tready
);

  localparam M_MAX = `CHV_WIN_M_ROUND_MAX;
  localparam N_MAX = `CHV_WIN_N_FRAME_MAX;
  localparam N_W = `CHV_WIN_N_W;
  localparam W_W = `CHV_WIN_W_W;
  localparam BEAT_W = `CHV_WIN_FRAME_BEAT_W;

  reg [N_MAX-1:0] frame_reg;
  reg [N_MAX-1:0] update_reg;
  reg [M_MAX-1:0] reference_reg;

  reg out_valid_reg;
  reg out_last_reg;
  reg [63:0] out_data_reg;
  reg header0_reg;
  reg [63:0] header1_reg;
  reg header_only_reg;
  reg corrected_reg;
  reg failed_reg;
  reg final_reg;
  reg [BEAT_W-1:0] word_reg;
  reg [BEAT_W-1:0] word_last_reg;

  // header beats
  wire failure = (cmt_cause != `CHV_WIN_CAUSE_NONE);
  wire timeout = (cmt_cause == `CHV_WIN_CAUSE_TIMEOUT);
  reg [63:0] header0;
  reg [63:0] header1;

  always @* begin
    header0 = 64'd0;
    header0[`CHV_WIN_HDR_TAG_LSB+:`CHV_WIN_TAG_W] = cmt_tag;
    header0[`CHV_WIN_HDR_STATUS_LSB+:`CHV_WIN_RES_STATUS_W] = cmt_status;
    header0[`CHV_WIN_HDR_CORRECTED_BIT] = cmt_corrected;
    header0[`CHV_WIN_HDR_BAD_BIT] = cmt_bad;
    header0[`CHV_WIN_HDR_FAILURE_BIT] = failure;
    header0[`CHV_WIN_HDR_TIMEOUT_BIT] = timeout;
    header0[`CHV_WIN_HDR_FINAL_BIT] = cmt_final;
    header0[`CHV_WIN_HDR_STOP_BIT] = cmt_stop;
    header0[`CHV_WIN_HDR_CAUSE_LSB+:`CHV_WIN_CAUSE_W] = cmt_cause;
    header0[`CHV_WIN_HDR_ERR_LSB+:`CHV_WIN_ERR_W] = cmt_err;
    header0[`CHV_WIN_HDR_ITER_LSB+:`CHV_WIN_ITER_W] = cmt_iter;
    header0[`CHV_WIN_HDR_TRIALS_LSB+:`CHV_WIN_TRIALS_W] = cmt_trials;

    header1 = 64'd0;
    header1[`CHV_WIN_HDR_ROUND_LSB+:`CHV_WIN_ROUND_W] = cmt_round;
    header1[`CHV_WIN_HDR_COUNT_LSB+:W_W] = cmt_count;
    header1[`CHV_WIN_HDR_BEST_U_LSB+:`CHV_WIN_BEST_U_W] = cmt_best_u;
  end

  // update words, zero for a failed window. Bits at or above n are never toggled, because the
  // start check holds every data index below n.
  wire [N_W-1:0] n_less = cfg_n - 1'b1;
  wire unused_n_bits = ^{n_less[N_W-1:BEAT_W+6], n_less[5:0]};
  wire [63:0] update_word = update_reg[{word_reg, 6'd0}+:64] & {64{corrected_reg}};

  // packet
  wire out_take = out_valid_reg && m_axis_commit_tready;
  wire packet_end = out_take && out_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg   <= 1'b0;
      out_last_reg    <= 1'b0;
      out_data_reg    <= 64'd0;
      header0_reg     <= 1'b0;
      header1_reg     <= 64'd0;
      header_only_reg <= 1'b0;
      corrected_reg   <= 1'b0;
      failed_reg      <= 1'b0;
      final_reg       <= 1'b0;
      word_reg        <= {BEAT_W{1'b0}};
      word_last_reg   <= {BEAT_W{1'b0}};
    end else begin
      if (cmt_req) begin
        out_valid_reg   <= 1'b1;
        out_last_reg    <= 1'b0;
        out_data_reg    <= header0;
        header0_reg     <= 1'b1;
        header1_reg     <= header1;
        header_only_reg <= cmt_header_only;
        corrected_reg   <= cmt_corrected;
        failed_reg      <= failure;
        final_reg       <= cmt_final;
        word_reg        <= {BEAT_W{1'b0}};
        word_last_reg   <= n_less[BEAT_W+5:6];
      end else if (out_take) begin
        if (out_last_reg) begin
          out_valid_reg <= 1'b0;
          out_last_reg  <= 1'b0;
        end else if (header0_reg) begin
          header0_reg  <= 1'b0;
          out_data_reg <= header1_reg;
          out_last_reg <= header_only_reg;
        end else begin
          out_data_reg <= update_word;
          out_last_reg <= (word_reg == word_last_reg);
          word_reg     <= word_reg + 1'b1;
        end
      end
    end
  end

  // The update is cleared in the cycle after the last beat, so that tready does not reach every
  // update bit. No toggle or commit can come that early.
  reg clear_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_reg <= 1'b0;
    end else begin
      clear_reg <= packet_end;
    end
  end

  // frame, update and reference
  reg [N_MAX-1:0] update_next;

  always @* begin
    update_next = clear_reg ? {N_MAX{1'b0}} : update_reg;
    if (update_toggle) begin
      update_next[update_index] = !update_next[update_index];
    end
  end

  wire apply = cmt_req && cmt_corrected;

  always @(posedge clk) begin
    if (!rst_n || stream_start) begin
      frame_reg     <= {N_MAX{1'b0}};
      update_reg    <= {N_MAX{1'b0}};
      reference_reg <= {M_MAX{1'b0}};
    end else begin
      update_reg <= update_next;
      if (apply) begin
        frame_reg <= frame_reg ^ update_reg;
      end
      if (apply || ref_load) begin
        reference_reg <= boundary;
      end
    end
  end

  assign cmt_done = packet_end;
  assign cmt_failed = packet_end && failed_reg;
  assign cmt_final_sent = packet_end && final_reg;
  assign reference = reference_reg;
  assign frame_word = frame_reg[{frame_word_index, 5'd0}+:32];

  assign m_axis_commit_tdata = out_data_reg;
  assign m_axis_commit_tlast = out_last_reg;
  assign m_axis_commit_tvalid = out_valid_reg;

endmodule
