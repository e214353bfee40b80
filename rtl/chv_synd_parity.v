`include "chv_defs.vh"

module chv_synd_parity #(
    parameter N_MAX     = `CHV_N_MAX,
    parameter M_MAX     = `CHV_M_MAX,
    parameter E_MAX     = `CHV_E_MAX,
    parameter LANES     = `CHV_LANES,
    parameter SNAPSHOTS = `CHV_SNAPSHOTS,
    parameter W_MAX     = `CHV_W_MAX
) (
    clk,
    rst_n,
    synd_buf0,
    synd_buf1,
    job_synd_buf,
    job_start,
    pipe_adv_front,
    pipe_adv_back,
    de_valid,
    de_lane_valid,
    de_lane_desc,
    de_desc_valid,
    de_desc_check,
    rd_desc_synd,
    pa_valid,
    pa_parity,
    pa_last_row,
    pa_hd_new,
    pa_prev_hd,
    pa_late,
    os_check_unsat,
    sum_valid,
    sum_unsat,
    sum_late,
    sum_exact
);

  `include "chv_params.vh"

  input wire clk;
  input wire rst_n;

  input wire [M_MAX-1:0] synd_buf0;
  input wire [M_MAX-1:0] synd_buf1;
  input wire job_synd_buf;
  input wire job_start;

  input wire pipe_adv_front;
  input wire pipe_adv_back;

  input wire de_valid;
  input wire [LANES-1:0] de_lane_valid;
  input wire [LANES*DESC_W-1:0] de_lane_desc;
  input wire [CPW-1:0] de_desc_valid;
  input wire [CPW*CHK_W-1:0] de_desc_check;
  output wire [CPW-1:0] rd_desc_synd;

  input wire pa_valid;
  input wire pa_parity;
  input wire pa_last_row;
  input wire [LANES-1:0] pa_hd_new;
  input wire [LANES-1:0] pa_prev_hd;
  input wire [LANES-1:0] pa_late;
  output wire [CPW-1:0] os_check_unsat;
  output wire sum_valid;
  output wire [`CHV_U_W-1:0] sum_unsat;
  output wire [`CHV_U_W-1:0] sum_late;
  output wire [`CHV_U_W-1:0] sum_exact;

  localparam DESC_COUNT_W = $clog2(CPW + 1);
  localparam LANE_COUNT_W = $clog2(LANES + 1);

  // syndrome gather
  wire [M_MAX-1:0] job_synd = job_synd_buf ? synd_buf1 : synd_buf0;
  wire [  CPW-1:0] de_desc_synd;

  genvar desc;
  generate
    for (desc = 0; desc < CPW; desc = desc + 1) begin : g_gather
      chv_synd_gather #(
          .SEL_W(CHK_W)
      ) u_gather (
          .bits   (job_synd),
          .sel    (de_desc_check[desc*CHK_W+:CHK_W]),
          .bit_out(de_desc_synd[desc])
      );
    end
  endgenerate

  // row carry from DE to PA
  reg [         CPW-1:0] rd_synd_reg;
  reg [         CPW-1:0] rd_desc_valid_reg;
  reg [       LANES-1:0] rd_lane_valid_reg;
  reg [LANES*DESC_W-1:0] rd_lane_desc_reg;
  reg [         CPW-1:0] sc_synd_reg;
  reg [         CPW-1:0] sc_desc_valid_reg;
  reg [       LANES-1:0] sc_lane_valid_reg;
  reg [LANES*DESC_W-1:0] sc_lane_desc_reg;
  reg [         CPW-1:0] wb_synd_reg;
  reg [         CPW-1:0] wb_desc_valid_reg;
  reg [       LANES-1:0] wb_lane_valid_reg;
  reg [LANES*DESC_W-1:0] wb_lane_desc_reg;
  reg [         CPW-1:0] pa_synd_reg;
  reg [         CPW-1:0] pa_desc_valid_reg;
  reg [       LANES-1:0] pa_lane_valid_reg;
  reg [LANES*DESC_W-1:0] pa_lane_desc_reg;

  always @(posedge clk) begin
    if (pipe_adv_front && de_valid) begin
      rd_synd_reg       <= de_desc_synd;
      rd_desc_valid_reg <= de_desc_valid;
      rd_lane_valid_reg <= de_lane_valid;
      rd_lane_desc_reg  <= de_lane_desc;
    end

    if (pipe_adv_back) begin
      sc_synd_reg       <= rd_synd_reg;
      sc_desc_valid_reg <= rd_desc_valid_reg;
      sc_lane_valid_reg <= rd_lane_valid_reg;
      sc_lane_desc_reg  <= rd_lane_desc_reg;
      wb_synd_reg       <= sc_synd_reg;
      wb_desc_valid_reg <= sc_desc_valid_reg;
      wb_lane_valid_reg <= sc_lane_valid_reg;
      wb_lane_desc_reg  <= sc_lane_desc_reg;
    end

    pa_synd_reg       <= wb_synd_reg;
    pa_desc_valid_reg <= wb_desc_valid_reg;
    pa_lane_valid_reg <= wb_lane_valid_reg;
    pa_lane_desc_reg  <= wb_lane_desc_reg;
  end

  assign rd_desc_synd = rd_synd_reg;

  // per-check parities
  reg     [         CPW-1:0] fast_parity;
  reg     [         CPW-1:0] exact_parity;
  reg     [DESC_COUNT_W-1:0] row_unsat;
  reg     [DESC_COUNT_W-1:0] row_exact;
  reg     [LANE_COUNT_W-1:0] row_late;
  integer                    lane;
  integer                    check;

  always @* begin
    fast_parity  = pa_synd_reg;
    exact_parity = pa_synd_reg;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (check = 0; check < CPW; check = check + 1) begin
        if (pa_lane_valid_reg[lane] &&
            pa_lane_desc_reg[lane*DESC_W+:DESC_W] == check[DESC_W-1:0]) begin
          fast_parity[check]  = fast_parity[check] ^ pa_hd_new[lane];
          exact_parity[check] = exact_parity[check] ^ pa_prev_hd[lane];
        end
      end
    end
    fast_parity = fast_parity & pa_desc_valid_reg;
    exact_parity = exact_parity & pa_desc_valid_reg;

    row_unsat = {DESC_COUNT_W{1'b0}};
    row_exact = {DESC_COUNT_W{1'b0}};
    for (check = 0; check < CPW; check = check + 1) begin
      row_unsat = row_unsat + {{(DESC_COUNT_W - 1) {1'b0}}, fast_parity[check]};
      row_exact = row_exact + {{(DESC_COUNT_W - 1) {1'b0}}, exact_parity[check]};
    end

    row_late = {LANE_COUNT_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      row_late = row_late + {{(LANE_COUNT_W - 1) {1'b0}}, pa_late[lane] & pa_lane_valid_reg[lane]};
    end

    if (pa_parity) begin
      row_unsat = {DESC_COUNT_W{1'b0}};
      row_late  = {LANE_COUNT_W{1'b0}};
    end
  end

  // touch marks come from the exact parities, which see the previous sweep's final decisions
  reg [CPW-1:0] os_unsat_reg;

  always @(posedge clk) begin
    os_unsat_reg <= exact_parity;
  end

  assign os_check_unsat = os_unsat_reg;

  // sweep summary
  reg sum_valid_reg;
  reg [`CHV_U_W-1:0] sum_unsat_reg;
  reg [`CHV_U_W-1:0] sum_late_reg;
  reg [`CHV_U_W-1:0] sum_exact_reg;
  reg [`CHV_U_W-1:0] acc_unsat_reg;
  reg [`CHV_U_W-1:0] acc_late_reg;
  reg [`CHV_U_W-1:0] acc_exact_reg;

  wire [`CHV_U_W-1:0] total_unsat = acc_unsat_reg + {{(`CHV_U_W - DESC_COUNT_W) {1'b0}}, row_unsat};
  wire [`CHV_U_W-1:0] total_late = acc_late_reg + {{(`CHV_U_W - LANE_COUNT_W) {1'b0}}, row_late};
  wire [`CHV_U_W-1:0] total_exact = acc_exact_reg + {{(`CHV_U_W - DESC_COUNT_W) {1'b0}}, row_exact};

  always @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_reg <= 1'b0;
      sum_unsat_reg <= {`CHV_U_W{1'b0}};
      sum_late_reg  <= {`CHV_U_W{1'b0}};
      sum_exact_reg <= {`CHV_U_W{1'b0}};
      acc_unsat_reg <= {`CHV_U_W{1'b0}};
      acc_late_reg  <= {`CHV_U_W{1'b0}};
      acc_exact_reg <= {`CHV_U_W{1'b0}};
    end else begin
      sum_valid_reg <= pa_valid && pa_last_row;
      if (pa_valid && pa_last_row) begin
        sum_unsat_reg <= total_unsat;
        sum_late_reg  <= total_late;
        sum_exact_reg <= total_exact;
      end

      if (job_start || (pa_valid && pa_last_row)) begin
        acc_unsat_reg <= {`CHV_U_W{1'b0}};
        acc_late_reg  <= {`CHV_U_W{1'b0}};
        acc_exact_reg <= {`CHV_U_W{1'b0}};
      end else if (pa_valid) begin
        acc_unsat_reg <= total_unsat;
        acc_late_reg  <= total_late;
        acc_exact_reg <= total_exact;
      end
    end
  end

  assign sum_valid = sum_valid_reg;
  assign sum_unsat = sum_unsat_reg;
  assign sum_late  = sum_late_reg;
  assign sum_exact = sum_exact_reg;

endmodule
