`include "chv_win_defs.vh"

module chv_win_top (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire [`CHV_WIN_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [                    31:0] s_axil_wdata,
    input  wire [                     3:0] s_axil_wstrb,
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    output wire [                     1:0] s_axil_bresp,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    input  wire [`CHV_WIN_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    output wire [                    31:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,

    // rounds
    input  wire [63:0] s_axis_round_tdata,
    input  wire        s_axis_round_tuser,
    input  wire        s_axis_round_tlast,
    input  wire        s_axis_round_tvalid,
    output wire        s_axis_round_tready,

    // decoder registers
    output wire [31:0] m_axil_awaddr,
    output wire        m_axil_awvalid,
    input  wire        m_axil_awready,
    output wire [31:0] m_axil_wdata,
    output wire [ 3:0] m_axil_wstrb,
    output wire        m_axil_wvalid,
    input  wire        m_axil_wready,
    input  wire [ 1:0] m_axil_bresp,
    input  wire        m_axil_bvalid,
    output wire        m_axil_bready,

    // window syndromes
    output wire [                    63:0] m_axis_synd_tdata,
    output wire [`CHV_WIN_SYND_USER_W-1:0] m_axis_synd_tuser,
    output wire                            m_axis_synd_tlast,
    output wire                            m_axis_synd_tvalid,
    input  wire                            m_axis_synd_tready,

    // decoder results
    input  wire [              63:0] s_axis_res_tdata,
    input  wire [`CHV_WIN_TAG_W-1:0] s_axis_res_tuser,
    input  wire                      s_axis_res_tlast,
    input  wire                      s_axis_res_tvalid,
    output wire                      s_axis_res_tready,

    // commits
    output wire [63:0] m_axis_commit_tdata,
    output wire        m_axis_commit_tlast,
    output wire        m_axis_commit_tvalid,
    input  wire        m_axis_commit_tready,

    output wire irq
);

  localparam M_ROUND_MAX = `CHV_WIN_M_ROUND_MAX;

  // settings and stream control
  wire [`CHV_WIN_M_W-1:0] cfg_m;
  wire [`CHV_WIN_N_W-1:0] cfg_n;
  wire [`CHV_WIN_W_W-1:0] cfg_w;
  wire [`CHV_WIN_W_W-1:0] cfg_c;
  wire [`CHV_WIN_VARS_W-1:0] cfg_vars;
  wire cfg_ref_mode;
  wire [31:0] cfg_dec_base;
  wire [`CHV_WIN_TIMEOUT_W-1:0] cfg_timeout;
  wire checking;
  wire stream_start;
  wire stop_req;
  wire [`CHV_WIN_STATE_W-1:0] seq_state;

  // intake and ring
  wire [`CHV_WIN_ROUND_W-1:0] t0;
  wire [`CHV_WIN_ROUND_W-1:0] rounds_in;
  wire [`CHV_WIN_ROUND_W-1:0] rounds_done;
  wire last_received;
  wire [`CHV_WIN_SLOTS-1:0] slot_bad;
  wire round_written;
  wire round_bad;
  wire round_dropped;
  wire ring_wr_en;
  wire [`CHV_WIN_RING_ADDR_W-1:0] ring_wr_addr;
  wire [63:0] ring_wr_data;
  wire ring_rd_en;
  wire [`CHV_WIN_RING_ADDR_W-1:0] ring_rd_addr;
  wire [63:0] ring_rd_data;

  // window, submit and timeout
  wire sub_req;
  wire sub_abort;
  wire [`CHV_WIN_TAG_W-1:0] sub_tag;
  wire sub_ready;
  wire sub_done;
  wire sub_okay;
  wire [`CHV_WIN_TAG_W-1:0] next_tag;
  wire job_outstanding;

  // build
  wire build_start;
  wire [`CHV_WIN_SLOT_W-1:0] build_slot;
  wire [`CHV_WIN_W_W-1:0] build_real;
  wire [`CHV_WIN_W_W-1:0] build_capture;
  wire build_ref_only;
  wire [`CHV_WIN_TAG_W-1:0] build_tag;
  wire [`CHV_WIN_BITS_W-1:0] build_bits;
  wire build_ready;
  wire build_done;
  wire build_busy;
  wire job_dead;
  /* verilator lint_off SYMRSVDWORD */
  wire [M_ROUND_MAX-1:0] reference;
  /* verilator lint_on SYMRSVDWORD */
  wire [M_ROUND_MAX-1:0] boundary;

  // result and scatter
  wire job_live;
  wire [`CHV_WIN_TAG_W-1:0] job_tag;
  wire [`CHV_WIN_W_W-1:0] job_commit;
  wire header_accept;
  wire res_header;
  wire res_done;
  wire res_corrected;
  wire [`CHV_WIN_CAUSE_W-1:0] res_cause;
  wire [`CHV_WIN_RES_STATUS_W-1:0] res_status;
  wire [`CHV_WIN_ERR_W-1:0] res_err;
  wire [`CHV_WIN_ITER_W-1:0] res_iter;
  wire [`CHV_WIN_TRIALS_W-1:0] res_trials;
  wire [`CHV_WIN_BEST_U_W-1:0] res_best_u;
  wire res_stale;
  wire [`CHV_WIN_TAG_W-1:0] res_stale_tag;
  wire update_toggle;
  wire [`CHV_WIN_QUBIT_W-1:0] update_index;
  wire boundary_toggle;
  wire [`CHV_WIN_CHK_W-1:0] boundary_index;

  // map
  wire map_rd_en;
  wire [`CHV_WIN_MAP_ADDR_W-1:0] map_rd_addr;
  wire [63:0] map_rd_data;
  wire regs_map_en;
  wire regs_map_we;
  wire [`CHV_WIN_MAP_ADDR_W-1:0] regs_map_addr;
  wire [63:0] regs_map_wdata;
  wire [63:0] regs_map_wmask;

  // commit
  wire cmt_req;
  wire cmt_header_only;
  wire cmt_corrected;
  wire [`CHV_WIN_TAG_W-1:0] cmt_tag;
  wire [`CHV_WIN_RES_STATUS_W-1:0] cmt_status;
  wire [`CHV_WIN_CAUSE_W-1:0] cmt_cause;
  wire cmt_bad;
  wire cmt_final;
  wire cmt_stop;
  wire [`CHV_WIN_ERR_W-1:0] cmt_err;
  wire [`CHV_WIN_ITER_W-1:0] cmt_iter;
  wire [`CHV_WIN_TRIALS_W-1:0] cmt_trials;
  wire [`CHV_WIN_ROUND_W-1:0] cmt_round;
  wire [`CHV_WIN_W_W-1:0] cmt_count;
  wire [`CHV_WIN_BEST_U_W-1:0] cmt_best_u;
  wire ref_load;
  wire cmt_done;
  wire cmt_failed;
  wire cmt_final_sent;
  wire [`CHV_WIN_FRAME_WORD_W-1:0] frame_word_index;
  wire [31:0] frame_word;

  // ring, intake writes and build reads
  chv_ram_2p #(
      .DEPTH (`CHV_WIN_RING_DEPTH),
      .WIDTH (64),
      .ADDR_W(`CHV_WIN_RING_ADDR_W)
  ) u_ring (
      .clk(clk),
      .rd_en(ring_rd_en),
      .rd_addr(ring_rd_addr),
      .rd_data(ring_rd_data),
      .wr_en(ring_wr_en),
      .wr_addr(ring_wr_addr),
      .wr_data(ring_wr_data)
  );

  // map, the registers' port while idle and the scatter's otherwise
  wire map_to_regs = (seq_state == `CHV_WIN_STATE_IDLE);
  wire map_en = map_to_regs ? regs_map_en : map_rd_en;
  wire map_we = map_to_regs & regs_map_we;
  wire [`CHV_WIN_MAP_ADDR_W-1:0] map_addr = map_to_regs ? regs_map_addr : map_rd_addr;

  chv_ram_1p #(
      .DEPTH (`CHV_WIN_MAP_WORDS),
      .WIDTH (64),
      .ADDR_W(`CHV_WIN_MAP_ADDR_W)
  ) u_map (
      .clk(clk),
      .en(map_en),
      .we(map_we),
      .addr(map_addr),
      .wdata(regs_map_wdata),
      .wmask(regs_map_wmask),
      .rdata(map_rd_data)
  );

  chv_win_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .cfg_m(cfg_m),
      .cfg_n(cfg_n),
      .cfg_w(cfg_w),
      .cfg_c(cfg_c),
      .cfg_vars(cfg_vars),
      .cfg_ref_mode(cfg_ref_mode),
      .cfg_dec_base(cfg_dec_base),
      .cfg_timeout(cfg_timeout),
      .checking(checking),
      .stream_start(stream_start),
      .stop_req(stop_req),
      .seq_state(seq_state),
      .t0(t0),
      .rounds_in(rounds_in),
      .last_received(last_received),
      .next_tag(next_tag),
      .job_outstanding(job_outstanding),
      .build_busy(build_busy),
      .round_written(round_written),
      .round_bad(round_bad),
      .round_dropped(round_dropped),
      .res_stale(res_stale),
      .cmt_done(cmt_done),
      .cmt_failed(cmt_failed),
      .cmt_final_sent(cmt_final_sent),
      .cmt_header_only(cmt_header_only),
      .cmt_cause(cmt_cause),
      .frame_word_index(frame_word_index),
      .frame_word(frame_word),
      .regs_map_en(regs_map_en),
      .regs_map_we(regs_map_we),
      .regs_map_addr(regs_map_addr),
      .regs_map_wdata(regs_map_wdata),
      .regs_map_wmask(regs_map_wmask),
      .map_rd_data(map_rd_data),
      .irq(irq)
  );

  chv_win_intake u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_round_tdata(s_axis_round_tdata),
      .s_axis_round_tuser(s_axis_round_tuser),
      .s_axis_round_tlast(s_axis_round_tlast),
      .s_axis_round_tvalid(s_axis_round_tvalid),
      .s_axis_round_tready(s_axis_round_tready),
      .cfg_m(cfg_m),
      .checking(checking),
      .stream_start(stream_start),
      .seq_state(seq_state),
      .t0(t0),
      .rounds_in(rounds_in),
      .rounds_done(rounds_done),
      .last_received(last_received),
      .slot_bad(slot_bad),
      .round_written(round_written),
      .round_bad(round_bad),
      .round_dropped(round_dropped),
      .ring_wr_en(ring_wr_en),
      .ring_wr_addr(ring_wr_addr),
      .ring_wr_data(ring_wr_data)
  );

  chv_win_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_m(cfg_m),
      .cfg_w(cfg_w),
      .cfg_c(cfg_c),
      .cfg_ref_mode(cfg_ref_mode),
      .cfg_timeout(cfg_timeout),
      .stream_start(stream_start),
      .stop_req(stop_req),
      .seq_state(seq_state),
      .t0(t0),
      .next_tag(next_tag),
      .job_outstanding(job_outstanding),
      .rounds_done(rounds_done),
      .last_received(last_received),
      .slot_bad(slot_bad),
      .sub_req(sub_req),
      .sub_abort(sub_abort),
      .sub_tag(sub_tag),
      .sub_ready(sub_ready),
      .sub_done(sub_done),
      .sub_okay(sub_okay),
      .build_start(build_start),
      .build_slot(build_slot),
      .build_real(build_real),
      .build_capture(build_capture),
      .build_ref_only(build_ref_only),
      .build_bits(build_bits),
      .build_tag(build_tag),
      .build_ready(build_ready),
      .build_done(build_done),
      .job_dead(job_dead),
      .job_live(job_live),
      .job_tag(job_tag),
      .job_commit(job_commit),
      .header_accept(header_accept),
      .res_header(res_header),
      .res_done(res_done),
      .res_corrected(res_corrected),
      .res_cause(res_cause),
      .res_status(res_status),
      .res_err(res_err),
      .res_iter(res_iter),
      .res_trials(res_trials),
      .res_best_u(res_best_u),
      .res_stale(res_stale),
      .res_stale_tag(res_stale_tag),
      .cmt_req(cmt_req),
      .cmt_header_only(cmt_header_only),
      .cmt_corrected(cmt_corrected),
      .cmt_tag(cmt_tag),
      .cmt_status(cmt_status),
      .cmt_cause(cmt_cause),
      .cmt_bad(cmt_bad),
      .cmt_final(cmt_final),
      .cmt_stop(cmt_stop),
      .cmt_err(cmt_err),
      .cmt_iter(cmt_iter),
      .cmt_trials(cmt_trials),
      .cmt_round(cmt_round),
      .cmt_count(cmt_count),
      .cmt_best_u(cmt_best_u),
      .ref_load(ref_load),
      .cmt_done(cmt_done)
  );

  chv_win_submit u_submit (
      .clk(clk),
      .rst_n(rst_n),
      .sub_req(sub_req),
      .sub_abort(sub_abort),
      .sub_tag(sub_tag),
      .cfg_dec_base(cfg_dec_base),
      .sub_ready(sub_ready),
      .sub_done(sub_done),
      .sub_okay(sub_okay),
      .m_axil_awaddr(m_axil_awaddr),
      .m_axil_awvalid(m_axil_awvalid),
      .m_axil_awready(m_axil_awready),
      .m_axil_wdata(m_axil_wdata),
      .m_axil_wstrb(m_axil_wstrb),
      .m_axil_wvalid(m_axil_wvalid),
      .m_axil_wready(m_axil_wready),
      .m_axil_bresp(m_axil_bresp),
      .m_axil_bvalid(m_axil_bvalid),
      .m_axil_bready(m_axil_bready)
  );

  chv_win_build u_build (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_m(cfg_m),
      .cfg_w(cfg_w),
      .stream_start(stream_start),
      .build_start(build_start),
      .build_slot(build_slot),
      .build_real(build_real),
      .build_capture(build_capture),
      .build_ref_only(build_ref_only),
      .build_bits(build_bits),
      .build_tag(build_tag),
      .build_ready(build_ready),
      .build_done(build_done),
      .build_busy(build_busy),
      .job_dead(job_dead),
      .slot_bad(slot_bad),
      /* verilator lint_off SYMRSVDWORD */
      .reference(reference),
      .boundary(boundary),
      .boundary_toggle(boundary_toggle),
      .boundary_index(boundary_index),
      .ring_rd_en(ring_rd_en),
      .ring_rd_addr(ring_rd_addr),
      .ring_rd_data(ring_rd_data),
      .m_axis_synd_tdata(m_axis_synd_tdata),
      .m_axis_synd_tuser(m_axis_synd_tuser),
      .m_axis_synd_tlast(m_axis_synd_tlast),
      .m_axis_synd_tvalid(m_axis_synd_tvalid),
      .m_axis_synd_tready(m_axis_synd_tready)
  );

  chv_win_scatter u_scatter (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_res_tdata(s_axis_res_tdata),
      .s_axis_res_tuser(s_axis_res_tuser),
      .s_axis_res_tlast(s_axis_res_tlast),
      .s_axis_res_tvalid(s_axis_res_tvalid),
      .s_axis_res_tready(s_axis_res_tready),
      .job_live(job_live),
      .job_tag(job_tag),
      .job_commit(job_commit),
      .cfg_vars(cfg_vars),
      .header_accept(header_accept),
      .res_header(res_header),
      .res_done(res_done),
      .res_corrected(res_corrected),
      .res_cause(res_cause),
      .res_status(res_status),
      .res_err(res_err),
      .res_iter(res_iter),
      .res_trials(res_trials),
      .res_best_u(res_best_u),
      .res_stale(res_stale),
      .res_stale_tag(res_stale_tag),
      .update_toggle(update_toggle),
      .update_index(update_index),
      .boundary_toggle(boundary_toggle),
      .boundary_index(boundary_index),
      .map_rd_en(map_rd_en),
      .map_rd_addr(map_rd_addr),
      .map_rd_data(map_rd_data)
  );

  chv_win_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_n(cfg_n),
      .stream_start(stream_start),
      .cmt_req(cmt_req),
      .cmt_header_only(cmt_header_only),
      .cmt_corrected(cmt_corrected),
      .cmt_tag(cmt_tag),
      .cmt_status(cmt_status),
      .cmt_cause(cmt_cause),
      .cmt_bad(cmt_bad),
      .cmt_final(cmt_final),
      .cmt_stop(cmt_stop),
      .cmt_err(cmt_err),
      .cmt_iter(cmt_iter),
      .cmt_trials(cmt_trials),
      .cmt_round(cmt_round),
      .cmt_count(cmt_count),
      .cmt_best_u(cmt_best_u),
      .cmt_done(cmt_done),
      .cmt_failed(cmt_failed),
      .cmt_final_sent(cmt_final_sent),
      .ref_load(ref_load),
      .boundary(boundary),
      /* verilator lint_off SYMRSVDWORD */
      .reference(reference),
      .update_toggle(update_toggle),
      .update_index(update_index),
      .frame_word_index(frame_word_index),
      .frame_word(frame_word),
      .m_axis_commit_tdata(m_axis_commit_tdata),
      .m_axis_commit_tlast(m_axis_commit_tlast),
      .m_axis_commit_tvalid(m_axis_commit_tvalid),
      .m_axis_commit_tready(m_axis_commit_tready)
  );

endmodule
