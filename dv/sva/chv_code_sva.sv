`include "chv_defs.vh"
`default_nettype none

module chv_code_sva #(
    parameter M_MAX = `CHV_M_MAX,
    parameter W_MAX = `CHV_W_MAX,
    parameter DE_W  = 1
) (
    input wire clk,
    input wire rst_n,

    input wire [`CHV_AXI_ID_W-1:0] s_axi_awid,
    input wire [              7:0] s_axi_awlen,
    input wire [              2:0] s_axi_awsize,
    input wire [              1:0] s_axi_awburst,
    input wire                     s_axi_awvalid,
    input wire                     s_axi_awready,
    input wire                     s_axi_wlast,
    input wire                     s_axi_wvalid,
    input wire                     s_axi_wready,
    input wire [`CHV_AXI_ID_W-1:0] s_axi_bid,
    input wire [              1:0] s_axi_bresp,
    input wire                     s_axi_bvalid,
    input wire                     s_axi_bready,
    input wire [`CHV_AXI_ID_W-1:0] s_axi_arid,
    input wire [              7:0] s_axi_arlen,
    input wire                     s_axi_arvalid,
    input wire                     s_axi_arready,
    input wire [`CHV_AXI_ID_W-1:0] s_axi_rid,
    input wire [             63:0] s_axi_rdata,
    input wire [              1:0] s_axi_rresp,
    input wire                     s_axi_rlast,
    input wire                     s_axi_rvalid,
    input wire                     s_axi_rready,

    input wire            commit_start,
    input wire            commit_done,
    input wire [     1:0] code_state,
    input wire            code_zero,
    input wire            jobs_active,
    input wire            table_wr,
    input wire [     1:0] prior_wr,
    input wire            check_busy,
    input wire            is_valid,
    input wire            pipe_adv_front,
    input wire            prior_rd_en,
    input wire            prior_rd_buf,
    input wire [DE_W-1:0] de_bus
);
  // checks that look back a cycle start two edges after reset release, since
  // rst_n may rise on a clock edge and the past sample would predate the reset
  logic reset_settled = 1'b0;
  logic reset_released = 1'b0;
  always @(posedge clk) begin
    reset_released <= rst_n;
    reset_settled  <= reset_released && rst_n;
  end

  localparam [1:0] RESP_SLVERR = 2'b10;
  // the forward pass of a table without a row fault takes a cycle for each valid descriptor,
  // which are at most M_MAX, and one for each idle row, so a pass ends within M_MAX + 2 W_MAX + 12
  localparam PASS_LIMIT = M_MAX + 2 * W_MAX + 16;

  wire                      aw_fire = s_axi_awvalid && s_axi_awready;
  wire                      w_fire = s_axi_wvalid && s_axi_wready;
  wire                      b_fire = s_axi_bvalid && s_axi_bready;
  wire                      ar_fire = s_axi_arvalid && s_axi_arready;
  wire                      r_fire = s_axi_rvalid && s_axi_rready;

  // write burst bookkeeping
  logic                     write_open;
  logic                     wlast_seen;
  logic                     burst_bad;
  logic [`CHV_AXI_ID_W-1:0] awid_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      wlast_seen <= 1'b0;
      burst_bad  <= 1'b0;
      awid_seen  <= '0;
    end else begin
      if (aw_fire) begin
        write_open <= 1'b1;
        wlast_seen <= 1'b0;
        burst_bad  <= (s_axi_awburst != 2'b01) || (s_axi_awsize != 3'd3);
        awid_seen  <= s_axi_awid;
      end
      if (w_fire && s_axi_wlast) begin
        wlast_seen <= 1'b1;
      end
      if (b_fire) begin
        write_open <= 1'b0;
      end
    end
  end

  // read burst bookkeeping
  logic                     read_open;
  logic [              8:0] beats_left;
  logic [`CHV_AXI_ID_W-1:0] arid_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open  <= 1'b0;
      beats_left <= '0;
      arid_seen  <= '0;
    end else if (ar_fire) begin
      read_open  <= 1'b1;
      beats_left <= {1'b0, s_axi_arlen} + 9'd1;
      arid_seen  <= s_axi_arid;
    end else if (r_fire) begin
      beats_left <= beats_left - 9'd1;
      if (beats_left == 9'd1) begin
        read_open <= 1'b0;
      end
    end
  end

  // commit bookkeeping
  logic commit_open;
  int   pass_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_open <= 1'b0;
      pass_cycles <= 0;
    end else begin
      if (commit_start) begin
        commit_open <= 1'b1;
        pass_cycles <= 0;
      end else if (commit_done) begin
        commit_open <= 1'b0;
      end else if (commit_open) begin
        pass_cycles <= pass_cycles + 1;
      end
    end
  end

  // reset
  ready_low_after_reset :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> !s_axi_awready && !s_axi_wready && !s_axi_bvalid && !s_axi_arready && !s_axi_rvalid);

  // one write burst at a time
  aw_blocked_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) write_open |-> !s_axi_awready);

  w_only_inside_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wready |-> write_open && !wlast_seen);

  b_after_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> write_open && wlast_seen);

  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) s_axi_bvalid && !s_axi_bready |=>
      s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));

  bid_matches_awid :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> s_axi_bid == awid_seen);

  bad_burst_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && burst_bad |->
      s_axi_bresp == RESP_SLVERR);

  // read bursts
  ar_blocked_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) read_open |-> !s_axi_arready);

  r_only_inside_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> read_open);

  r_fields :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |->
      s_axi_rid == arid_seen && s_axi_rdata == 64'd0 && s_axi_rresp == RESP_SLVERR);

  r_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |->
      s_axi_rlast == (beats_left == 9'd1));

  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled) s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rlast
  ));

  // memory ports shared by the slave, the check pass and the sweep
  table_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) table_wr |->
      !jobs_active && !check_busy && code_state != `CHV_CODE_CHECKING);

  sweep_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) is_valid && pipe_adv_front |->
      !table_wr && !check_busy);

  prior_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) prior_rd_en |-> !prior_wr[prior_rd_buf]);

  de_stable_without_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      !(is_valid && pipe_adv_front) && !check_busy && !$past(
      check_busy
  ) |=> $stable(
      de_bus
  ));

  // commit
  commit_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> commit_open);

  commit_done_result :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |->
      code_state == `CHV_CODE_COMMITTED || code_state == `CHV_CODE_FAILED);

  checking_while_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (code_state == `CHV_CODE_CHECKING) == (commit_open && !commit_done));

  pass_length :
  assert property (@(posedge clk) disable iff (!rst_n) commit_open |-> pass_cycles <= PASS_LIMIT);

  dims_zero_unless_committed :
  assert property (@(posedge clk) disable iff (!rst_n) code_state != `CHV_CODE_COMMITTED |->
      code_zero);

endmodule

bind chv_code chv_code_sva #(
    .M_MAX(M_MAX),
    .W_MAX(W_MAX),
    .DE_W($bits(
        {
          de_lane_var,
          de_lane_valid,
          de_lane_first,
          de_lane_last,
          de_lane_desc,
          de_lane_pos,
          de_desc_valid,
          de_desc_check,
          de_slots
        }
    ))
) u_code_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awid(s_axi_awid),
    .s_axi_awlen(s_axi_awlen),
    .s_axi_awsize(s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wlast(s_axi_wlast),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_arlen(s_axi_arlen),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .commit_start(commit_start),
    .commit_done(commit_done),
    .code_state(code_state),
    .code_zero((code_n == 0) && (code_m == 0) && (code_w == 0)),
    .jobs_active(jobs_active),
    .table_wr(table_wr),
    .prior_wr(prior_wr),
    .check_busy(check_busy),
    .is_valid(is_valid),
    .pipe_adv_front(pipe_adv_front),
    .prior_rd_en(prior_rd_en),
    .prior_rd_buf(prior_rd_buf),
    .de_bus({
      de_lane_var,
      de_lane_valid,
      de_lane_first,
      de_lane_last,
      de_lane_desc,
      de_lane_pos,
      de_desc_valid,
      de_desc_check,
      de_slots
    })
);

`default_nettype wire
