`include "chv_defs.vh"

module chv_synd_format #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    clk,
    rst_n,
    m_axis_tdata,
    m_axis_tuser,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    code_n,
    res_valid,
    res_tag,
    res_status,
    res_corr,
    res_err,
    res_iters,
    res_trials,
    res_best_u,
    res_sweeps,
    corr_word_addr,
    corr_word,
    result_busy,
    result_done,
    result_tag,
    result_status,
    result_err
);

  `include "chv_params.vh"

  input wire clk;
  input wire rst_n;

  output wire [63:0] m_axis_tdata;
  output wire [`CHV_TAG_W-1:0] m_axis_tuser;
  output wire m_axis_tlast;
  output wire m_axis_tvalid;
  input wire m_axis_tready;

  input wire [N_W-1:0] code_n;

  input wire res_valid;
  input wire [`CHV_TAG_W-1:0] res_tag;
  input wire [`CHV_STATUS_W-1:0] res_status;
  input wire res_corr;
  input wire [`CHV_ERR_W-1:0] res_err;
  input wire [`CHV_ITER_W-1:0] res_iters;
  input wire [`CHV_BUDGET_W-1:0] res_trials;
  input wire [`CHV_U_W-1:0] res_best_u;
  input wire [`CHV_SWEEPS_W-1:0] res_sweeps;
  output wire [CORR_WORD_W-1:0] corr_word_addr;
  input wire [63:0] corr_word;
  output wire result_busy;
  output wire result_done;
  output wire [`CHV_TAG_W-1:0] result_tag;
  output wire [`CHV_STATUS_W-1:0] result_status;
  output wire [`CHV_ERR_W-1:0] result_err;

  reg busy_reg;
  reg words_phase_reg;
  reg corr_reg;
  reg last_reg;
  reg [63:0] data_reg;
  reg [`CHV_TAG_W-1:0] tag_reg;
  reg [`CHV_STATUS_W-1:0] status_reg;
  reg [`CHV_ERR_W-1:0] err_reg;
  reg [`CHV_SWEEPS_W-1:0] sweeps_reg;
  reg [CORR_WORD_W-1:0] word_reg;
  reg [CORR_WORD_W-1:0] last_word_reg;
  reg [5:0] tail_bits_reg;
  reg done_reg;

  // packet shape from the committed N
  wire [CORR_WORD_W-1:0] last_word = code_n[N_W-2:6] - {{(CORR_WORD_W - 1) {1'b0}}, ~|code_n[5:0]};
  wire corr_send = res_corr && (code_n != {N_W{1'b0}});

  wire [63:0] header0 = {
    res_best_u, res_trials, res_iters, res_err, 3'b000, corr_send, res_status, res_tag
  };
  wire [63:0] header1 = {{(64 - `CHV_SWEEPS_W) {1'b0}}, sweeps_reg};

  // bits at or above N in the last word
  reg [63:0] word_mask;
  integer bit_index;

  always @* begin
    for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
      word_mask[bit_index] = (word_reg != last_word_reg) || (tail_bits_reg == 6'd0) ||
          (bit_index[5:0] < tail_bits_reg);
    end
  end

  wire take = res_valid && !busy_reg;
  wire beat_done = busy_reg && m_axis_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg        <= 1'b0;
      words_phase_reg <= 1'b0;
      corr_reg        <= 1'b0;
      last_reg        <= 1'b0;
      tag_reg         <= {`CHV_TAG_W{1'b0}};
      status_reg      <= {`CHV_STATUS_W{1'b0}};
      err_reg         <= {`CHV_ERR_W{1'b0}};
      word_reg        <= {CORR_WORD_W{1'b0}};
      last_word_reg   <= {CORR_WORD_W{1'b0}};
      tail_bits_reg   <= 6'd0;
      done_reg        <= 1'b0;
    end else begin
      done_reg <= beat_done && last_reg;

      if (take) begin
        busy_reg        <= 1'b1;
        words_phase_reg <= 1'b0;
        corr_reg        <= corr_send;
        last_reg        <= 1'b0;
        tag_reg         <= res_tag;
        status_reg      <= res_status;
        err_reg         <= res_err;
        word_reg        <= {CORR_WORD_W{1'b0}};
        last_word_reg   <= last_word;
        tail_bits_reg   <= code_n[5:0];
      end else if (beat_done) begin
        if (last_reg) begin
          busy_reg <= 1'b0;
        end else if (!words_phase_reg) begin
          words_phase_reg <= 1'b1;
          last_reg        <= !corr_reg;
        end else begin
          last_reg <= (word_reg == last_word_reg);
          word_reg <= word_reg + 1'b1;
        end
      end
    end
  end

  // beat payload
  always @(posedge clk) begin
    if (take) begin
      data_reg   <= header0;
      sweeps_reg <= res_sweeps;
    end else if (beat_done && !last_reg) begin
      data_reg <= words_phase_reg ? (corr_word & word_mask) : header1;
    end
  end

  assign m_axis_tvalid  = busy_reg;
  assign m_axis_tdata   = data_reg;
  assign m_axis_tuser   = tag_reg;
  assign m_axis_tlast   = last_reg;
  assign corr_word_addr = word_reg;
  assign result_busy    = busy_reg;
  assign result_done    = done_reg;
  assign result_tag     = tag_reg;
  assign result_status  = status_reg;
  assign result_err     = err_reg;

endmodule
