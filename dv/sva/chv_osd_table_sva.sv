`default_nettype none
`include "chv_osd_defs.vh"

module chv_osd_table_sva (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         s_axi_awvalid,
    input wire                         s_axi_awready,
    input wire                         s_axi_wvalid,
    input wire                         s_axi_wready,
    input wire                         s_axi_wlast,
    input wire [`CHV_OSD_AXI_ID_W-1:0] s_axi_bid,
    input wire [                  1:0] s_axi_bresp,
    input wire                         s_axi_bvalid,
    input wire                         s_axi_bready,
    input wire                         s_axi_arvalid,
    input wire                         s_axi_arready,
    input wire [                  7:0] s_axi_arlen,
    input wire [`CHV_OSD_AXI_ID_W-1:0] s_axi_rid,
    input wire [                 63:0] s_axi_rdata,
    input wire [                  1:0] s_axi_rresp,
    input wire                         s_axi_rlast,
    input wire                         s_axi_rvalid,
    input wire                         s_axi_rready,
    input wire                         block_busy,
    input wire                         commit_req,
    input wire                         commit_refused,
    input wire                         commit_done,
    input wire [                  1:0] tbl_state,
    input wire [                  1:0] table_state,
    input wire [                 15:0] committed_n,
    input wire [                 15:0] committed_e,
    input wire                         beat_write,
    input wire                         sel_ptr_rd_en,
    input wire                         sel_chk_rd_en,
    input wire                         elim_ptr_rd_en,
    input wire                         elim_chk_rd_en,
    input wire                         out_ptr_rd_en,
    input wire                         out_chk_rd_en,
    input wire                         pass_ptr_en,
    input wire                         pass_chk_en
);

  localparam [1:0] TBL_IDLE = 2'd0;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // look-back checks start two edges after reset, the checker has no reset
  logic reset_released = 1'b0;
  logic reset_settled = 1'b0;
  logic reset_edge = 1'b0;

  always @(posedge clk) begin
    reset_released <= rst_n;
    reset_settled <= reset_released && rst_n;
    reset_edge <= !rst_n;
  end

  quiet_after_reset :
  assert property (@(posedge clk) reset_edge |->
      !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid);

  // write bursts, one at a time
  logic write_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
    end else if (s_axi_awvalid && s_axi_awready) begin
      write_open <= 1'b1;
    end else if (s_axi_bvalid && s_axi_bready) begin
      write_open <= 1'b0;
    end
  end

  no_address_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) write_open |-> !s_axi_awready);

  no_data_outside_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !write_open |-> !s_axi_wready);

  no_response_outside_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !write_open |-> !s_axi_bvalid);

  response_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axi_wvalid && s_axi_wready && s_axi_wlast |=> s_axi_bvalid && !s_axi_wready);

  bvalid_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));

  // read bursts, one at a time, ARLEN+1 error beats
  logic read_open;
  logic [7:0] read_len;
  logic [7:0] read_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open  <= 1'b0;
      read_beats <= 8'd0;
    end else if (s_axi_arvalid && s_axi_arready) begin
      read_open  <= 1'b1;
      read_len   <= s_axi_arlen;
      read_beats <= 8'd0;
    end else if (s_axi_rvalid && s_axi_rready) begin
      read_beats <= read_beats + 8'd1;
      if (s_axi_rlast) begin
        read_open <= 1'b0;
      end
    end
  end

  no_address_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_open |-> !s_axi_arready);

  no_read_data_outside_burst :
  assert property (@(posedge clk) disable iff (!rst_n) !read_open |-> !s_axi_rvalid);

  read_last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rlast == (read_beats == read_len));

  read_is_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rresp == RESP_SLVERR && s_axi_rdata == 64'd0);

  rvalid_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rlast
  ));

  // table written only while free
  write_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_write |-> !block_busy && tbl_state == TBL_IDLE);

  // the memories outlive a reset, so a beat in a reset cycle must not reach them
  no_write_in_reset :
  assert property (@(posedge clk) !rst_n |-> !beat_write);

  // column-read port, one owner a cycle and never beside a write
  wire sel_reads = sel_ptr_rd_en || sel_chk_rd_en;
  wire elim_reads = elim_ptr_rd_en || elim_chk_rd_en;
  wire out_reads = out_ptr_rd_en || out_chk_rd_en;
  wire pass_reads = pass_ptr_en || pass_chk_en;

  one_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sel_reads, elim_reads, out_reads, pass_reads}
  ));

  no_read_beside_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_write |-> !(sel_reads || elim_reads || out_reads || pass_reads));

  core_reads_with_a_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_reads || elim_reads || out_reads |-> block_busy);

  pass_reads_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_reads |-> tbl_state != TBL_IDLE);

  // commit
  checking_matches_machine :
  assert property (@(posedge clk) disable iff (!rst_n)
      (table_state == `CHV_OSD_TABLE_CHECKING) == (tbl_state != TBL_IDLE));

  refused_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_req |-> commit_refused == (block_busy || tbl_state != TBL_IDLE));

  done_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) commit_done |-> tbl_state != TBL_IDLE);

  done_ends_checking :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      commit_done |=> tbl_state == TBL_IDLE && table_state != `CHV_OSD_TABLE_CHECKING);

  // the pass leaves within 3N + ceil(E/4) + 16 cycles of the request
  logic [31:0] checking_cycles;

  always @(posedge clk) begin
    if (!rst_n || tbl_state == TBL_IDLE) begin
      checking_cycles <= 32'd1;
    end else begin
      checking_cycles <= checking_cycles + 32'd1;
    end
  end

  pass_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      tbl_state != TBL_IDLE |->
      checking_cycles < 3 * 32'(committed_n) + ((32'(committed_e) + 32'd3) >> 2) + 32'd16);

  refused_cover :
  cover property (@(posedge clk) disable iff (!rst_n) commit_req && commit_refused);

  write_meets_commit_cover :
  cover property (@(posedge clk) disable iff (!rst_n) beat_write && commit_req && !commit_refused);

endmodule

`default_nettype wire
