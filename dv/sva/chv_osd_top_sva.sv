`default_nettype none
`include "chv_osd_defs.vh"

module chv_osd_top_sva (
    input wire                            clk,
    input wire                            rst_n,
    input wire [`CHV_OSD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input wire                            s_axil_awvalid,
    input wire                            s_axil_awready,
    input wire [                    31:0] s_axil_wdata,
    input wire                            s_axil_wvalid,
    input wire                            s_axil_wready,
    input wire [                     1:0] s_axil_bresp,
    input wire                            s_axil_bvalid,
    input wire                            s_axil_bready,
    input wire [`CHV_OSD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input wire                            s_axil_arvalid,
    input wire                            s_axil_arready,
    input wire [                    31:0] s_axil_rdata,
    input wire [                     1:0] s_axil_rresp,
    input wire                            s_axil_rvalid,
    input wire                            s_axil_rready,
    input wire [   `CHV_OSD_AXI_ID_W-1:0] s_axi_awid,
    input wire [ `CHV_OSD_AXI_ADDR_W-1:0] s_axi_awaddr,
    input wire                            s_axi_awvalid,
    input wire                            s_axi_awready,
    input wire [                    63:0] s_axi_wdata,
    input wire [                     7:0] s_axi_wstrb,
    input wire                            s_axi_wlast,
    input wire                            s_axi_wvalid,
    input wire                            s_axi_wready,
    input wire [   `CHV_OSD_AXI_ID_W-1:0] s_axi_bid,
    input wire [                     1:0] s_axi_bresp,
    input wire                            s_axi_bvalid,
    input wire                            s_axi_bready,
    input wire [   `CHV_OSD_AXI_ID_W-1:0] s_axi_arid,
    input wire [ `CHV_OSD_AXI_ADDR_W-1:0] s_axi_araddr,
    input wire [                     7:0] s_axi_arlen,
    input wire                            s_axi_arvalid,
    input wire                            s_axi_arready,
    input wire [   `CHV_OSD_AXI_ID_W-1:0] s_axi_rid,
    input wire [                    63:0] s_axi_rdata,
    input wire [                     1:0] s_axi_rresp,
    input wire                            s_axi_rlast,
    input wire                            s_axi_rvalid,
    input wire                            s_axi_rready,
    input wire [                    63:0] s_axis_tdata,
    input wire [      `CHV_OSD_TAG_W-1:0] s_axis_tuser,
    input wire                            s_axis_tlast,
    input wire                            s_axis_tvalid,
    input wire                            s_axis_tready,
    input wire [                    63:0] m_axis_tdata,
    input wire [      `CHV_OSD_TAG_W-1:0] m_axis_tuser,
    input wire                            m_axis_tlast,
    input wire                            m_axis_tvalid,
    input wire                            m_axis_tready,
    input wire                            irq,
    input wire [        `CHV_OSD_N_W-1:0] code_n,
    input wire                            job_ready,
    input wire                            job_take,
    input wire                            header_load,
    input wire                            result_done,
    input wire                            elim_done,
    input wire                            cs_rotate,
    input wire                            final_rotate,
    input wire [        `CHV_OSD_C_W-1:0] list_count,
    input wire [        `CHV_OSD_C_W-1:0] cols_used,
    input wire [        `CHV_OSD_R_W-1:0] rows_used,
    input wire                            reject_start,
    input wire                            core_abort,
    input wire [                     1:0] elim_outcome,
    input wire                            cs_done,
    input wire [     `CHV_OSD_CAND_W-1:0] cand_count,
    input wire                            sel_ptr_rd_en,
    input wire                            elim_ptr_rd_en,
    input wire                            out_ptr_rd_en,
    input wire [                    15:0] ptr_rd_start,
    input wire [                    15:0] ptr_rd_end
);

  // look-back checks start two edges after reset, the checker has no reset
  logic reset_released = 1'b0;
  logic reset_settled = 1'b0;
  logic reset_edge = 1'b0;

  always @(posedge clk) begin
    reset_released <= rst_n;
    reset_settled <= reset_released && rst_n;
    reset_edge <= !rst_n;
  end

  // no transfer in reset or cycle 0
  quiet_after_reset :
  assert property (@(posedge clk) reset_edge |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid &&
      !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid &&
      !s_axis_tready && !m_axis_tvalid && !irq);

  // block outputs held under backpressure
  axil_b_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  axil_r_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  axi_b_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));

  axi_r_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ));

  m_axis_holds :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  // host inputs held until taken
  axil_aw_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  axil_w_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ));

  axil_ar_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  axi_aw_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      s_axi_awaddr
  ) && $stable(
      s_axi_awid
  ));

  axi_w_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      s_axi_wdata
  ) && $stable(
      s_axi_wstrb
  ) && $stable(
      s_axi_wlast
  ));

  axi_ar_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      s_axi_araddr
  ) && $stable(
      s_axi_arlen
  ) && $stable(
      s_axi_arid
  ));

  s_axis_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_settled)
      s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ) && $stable(
      s_axis_tlast
  ));

  // s_axis ready stays high inside a packet
  logic s_in_packet;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_in_packet <= 1'b0;
    end else if (s_axis_tvalid && s_axis_tready) begin
      s_in_packet <= !s_axis_tlast;
    end
  end

  ready_inside_packet :
  assert property (@(posedge clk) disable iff (!rst_n) s_in_packet |-> s_axis_tready);

  // m_axis packets, tag on every beat, TLAST after the header or the correction
  logic [15:0] m_beat;
  logic [`CHV_OSD_TAG_W-1:0] m_tag;
  logic m_correction;
  wire [15:0] m_length = m_correction ? 16'd2 + 16'((32'(code_n) + 32'd63) >> 6) : 16'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_beat <= 16'd0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      m_beat <= m_axis_tlast ? 16'd0 : m_beat + 16'd1;
      if (m_beat == 16'd0) begin
        m_tag <= m_axis_tuser;
        m_correction <= m_axis_tdata[`CHV_OSD_RES0_CORR];
      end
    end
  end

  tag_in_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_beat == 16'd0 |->
      m_axis_tuser == m_axis_tdata[`CHV_OSD_RES0_TAG_LSB+:`CHV_OSD_TAG_W] && !m_axis_tlast);

  tag_on_every_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_beat != 16'd0 |-> m_axis_tuser == m_tag);

  last_on_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_beat != 16'd0 |-> m_axis_tlast == (m_beat == m_length - 16'd1));

  // job flow, every take ends in exactly one result with one header
  logic in_core;
  logic header_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_core <= 1'b0;
      header_seen <= 1'b0;
    end else begin
      if (job_take) begin
        in_core <= 1'b1;
        header_seen <= 1'b0;
      end else if (result_done) begin
        in_core <= 1'b0;
      end
      if (header_load) begin
        header_seen <= 1'b1;
      end
    end
  end

  take_when_ready_and_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> job_ready && !in_core);

  result_of_a_take :
  assert property (@(posedge clk) disable iff (!rst_n) result_done |-> in_core && header_seen);

  one_header_per_job :
  assert property (@(posedge clk) disable iff (!rst_n) header_load |->
      job_take || (in_core && !header_seen));

  one_rotate_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(cs_rotate && final_rotate));

  rows_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rows_used <= `CHV_OSD_R_MAX);

  columns_within_list :
  assert property (@(posedge clk) disable iff (!rst_n) elim_done |-> cols_used <= list_count);

  // results in arrival order, tags of the packets in the block
  logic [`CHV_OSD_TAG_W-1:0] arrival_tag[2];
  logic [1:0] arrivals;

  wire s_first = s_axis_tvalid && s_axis_tready && !s_in_packet;
  wire m_done = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrivals <= 2'd0;
    end else begin
      arrivals <= arrivals + {1'b0, s_first} - {1'b0, m_done};
      if (m_done) begin
        arrival_tag[0] <= arrival_tag[1];
      end
      if (s_first) begin
        arrival_tag[(arrivals == 2'd2 || (arrivals == 2'd1 && !m_done)) ? 1 : 0] <= s_axis_tuser;
      end
    end
  end

  at_most_two_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) arrivals <= 2'd2);

  result_of_a_packet :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> arrivals != 2'd0);

  results_in_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_beat == 16'd0 |-> m_axis_tuser == arrival_tag[0]);

  // cycle bound of every job, the terms its outcome reaches
  localparam C_MAX = `CHV_OSD_C_MAX;

  wire [15:0] ptr_weight = ptr_rd_end - ptr_rd_start;
  wire [15:0] ptr_words = (ptr_weight == 16'd0) ? 16'd0 :
      ((ptr_rd_end - 16'd1) >> 2) - (ptr_rd_start >> 2) + 16'd1;
  wire [31:0] hard_words = (32'(code_n) + 32'd63) >> 6;
  wire [31:0] soft_words = (32'(code_n) + 32'd7) >> 3;
  wire stall = m_axis_tvalid && !m_axis_tready;

  logic [2:0] ptr_owner;
  logic job_aborted;
  int job_cycles;
  int job_budget;
  int take_cycle;
  int cycle;

  always @(posedge clk) begin
    if (!rst_n) begin
      ptr_owner <= 3'b000;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      ptr_owner <= {out_ptr_rd_en, elim_ptr_rd_en, sel_ptr_rd_en};
      if (job_take) begin
        take_cycle <= cycle;
        job_aborted <= 1'b0;
        job_cycles <= 0;
        job_budget <= reject_start ? `CHV_OSD_BOUND_REJECTED : `CHV_OSD_BOUND_START +
            int'(hard_words) + `CHV_OSD_BOUND_RESIDUAL + int'(soft_words) + `CHV_OSD_BOUND_SELECT +
            `CHV_OSD_BOUND_BUILD + int'(hard_words) + `CHV_OSD_BOUND_RESULT;
      end else begin
        if (!stall) begin
          job_cycles <= job_cycles + 1;
        end
      end
      if (!job_take && !job_aborted) begin
        if (ptr_owner[0]) begin
          job_budget <= job_budget + int'(ptr_words) + 1;
        end
        if (ptr_owner[1]) begin
          job_budget <= job_budget + 2 * int'(ptr_weight) + int'(ptr_words) + 2;
        end
        if (ptr_owner[2]) begin
          job_budget <= job_budget + int'(ptr_words) + 2;
        end
        if (elim_done) begin
          job_budget <= job_budget + (cols_used < list_count ? `CHV_OSD_COL_WEIGHT_MAX : 0) +
              (elim_outcome != `CHV_OSD_ELIM_UNCOVERED ? 2 * int'(cols_used) + `CHV_OSD_BOUND_ELIM : 0);
        end
        if (cs_done) begin
          job_budget <= job_budget + C_MAX + int'(cand_count) + `CHV_OSD_BOUND_CANDIDATES + C_MAX +
              `CHV_OSD_BOUND_FINAL;
        end
      end
      if (core_abort) begin
        job_aborted <= 1'b1;
        job_budget <= cycle - (job_take ? cycle : take_cycle) + `CHV_OSD_BOUND_ABORT;
      end
    end
  end

  job_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_done |-> job_cycles + 1 <= job_budget);

  backpressure_cover :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);

  two_jobs_cover :
  cover property (@(posedge clk) disable iff (!rst_n) in_core && job_ready && s_in_packet);

endmodule

`default_nettype wire
