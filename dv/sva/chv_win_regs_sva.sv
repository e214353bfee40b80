`default_nettype none
`include "chv_win_defs.vh"

module chv_win_regs_sva (
    input wire clk,
    input wire rst_n,

    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready,
    input wire        s_axil_arvalid,
    input wire        s_axil_arready,
    input wire [31:0] s_axil_rdata,
    input wire [ 1:0] s_axil_rresp,
    input wire        s_axil_rvalid,
    input wire        s_axil_rready,

    input wire [      `CHV_WIN_M_W-1:0] cfg_m,
    input wire [      `CHV_WIN_N_W-1:0] cfg_n,
    input wire [      `CHV_WIN_W_W-1:0] cfg_w,
    input wire [      `CHV_WIN_W_W-1:0] cfg_c,
    input wire [   `CHV_WIN_VARS_W-1:0] cfg_vars,
    input wire                          cfg_ref_mode,
    input wire [                  31:0] cfg_dec_base,
    input wire [`CHV_WIN_TIMEOUT_W-1:0] cfg_timeout,
    input wire                          checking,
    input wire                          stream_start,
    input wire                          stop_req,
    input wire [  `CHV_WIN_STATE_W-1:0] seq_state,

    input wire round_written,
    input wire round_bad,
    input wire round_dropped,
    input wire res_stale,
    input wire cmt_done,
    input wire cmt_failed,
    input wire cmt_final_sent,
    input wire cmt_header_only,
    input wire [`CHV_WIN_CAUSE_W-1:0] cmt_cause,

    input wire regs_map_en,
    input wire regs_map_we,

    input wire irq,

    input wire                            wr_en,
    input wire [`CHV_WIN_AXIL_ADDR_W-3:0] wr_index,
    input wire [                    31:0] wr_data,
    input wire                            wr_error,
    input wire                            rd_en,
    input wire                            rd_error,
    input wire                            refused_reg,
    input wire                            start_reg,
    input wire [                     7:0] start_code_reg,
    input wire [                    12:0] start_entry_reg,
    input wire [      `CHV_WIN_IRQ_W-1:0] irq_status_reg,
    input wire [      `CHV_WIN_IRQ_W-1:0] irq_enable_reg,
    input wire [                    31:0] cnt_rounds_reg,
    input wire [                    31:0] cnt_bad_reg,
    input wire [                    31:0] cnt_dropped_reg,
    input wire [                    31:0] cnt_windows_reg,
    input wire [                    31:0] cnt_failed_reg,
    input wire [                    31:0] cnt_stale_reg,
    input wire [                    31:0] cnt_timeouts_reg
);

  localparam VARS_MAX = `CHV_WIN_VARS_MAX;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!$sampled(
      rst_n
  ));

  logic settled;
  logic reset_edge;

  always @(posedge clk) begin
    settled <= rst_n;
    reset_edge <= !rst_n;
  end

  wire [14:0] wr_offset = {wr_index, 2'b00};
  wire idle = seq_state == `CHV_WIN_STATE_IDLE && !checking;
  wire         map_write = wr_en && wr_offset >= `CHV_WIN_MAP_BASE &&
      32'(wr_index) - 32'(`CHV_WIN_MAP_BASE / 4) < VARS_MAX;
  wire start_write = wr_en && wr_offset == `CHV_WIN_REG_START;
  wire         setting_write = wr_en && wr_offset >= `CHV_WIN_REG_CFG_M &&
      wr_offset <= `CHV_WIN_REG_RESULT_TIMEOUT;

  // shadow of the map as the host wrote it
  logic [31:0] shadow[VARS_MAX];
  logic loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (map_write && idle) begin
      shadow[32'(wr_index)-32'(`CHV_WIN_MAP_BASE/4)] <= wr_data;
      loaded <= 1'b1;
    end
  end

  // expected outcome of a start, from the settings and the shadow
  function automatic [20:0] expect_start();
    logic [ 7:0] code;
    logic [12:0] entry;
    code  = `CHV_WIN_ERR_NONE;
    entry = '0;
    if (cfg_m == 0 || cfg_m > `CHV_WIN_M_ROUND_MAX) code = `CHV_WIN_ERR_M_RANGE;
    else if (cfg_n == 0 || cfg_n > `CHV_WIN_N_FRAME_MAX) code = `CHV_WIN_ERR_N_RANGE;
    else if (cfg_w == 0 || cfg_w > `CHV_WIN_W_MAX) code = `CHV_WIN_ERR_W_RANGE;
    else if (cfg_c == 0 || cfg_c > cfg_w) code = `CHV_WIN_ERR_C_RANGE;
    else if (32'(cfg_w) * 32'(cfg_m) > `CHV_WIN_CHECKS_MAX) code = `CHV_WIN_ERR_CHECKS_RANGE;
    else if (cfg_vars == 0 || cfg_vars > `CHV_WIN_VARS_MAX) code = `CHV_WIN_ERR_VARS_RANGE;
    else if (cfg_timeout == 0) code = `CHV_WIN_ERR_TIMEOUT_ZERO;
    else if (!loaded) code = `CHV_WIN_ERR_MAP_NOT_LOADED;
    else begin
      for (int v = 0; v < VARS_MAX && v < int'(cfg_vars); v++) begin
        logic [ 1:0] kind;
        logic [ 3:0] round;
        logic [11:0] index;
        kind  = shadow[v][1:0];
        round = shadow[v][11:8];
        index = shadow[v][27:16];
        if (kind == 2'd3) code = `CHV_WIN_ERR_MAP_KIND;
        else if (kind != 2'd0 && 5'(round) >= cfg_w) code = `CHV_WIN_ERR_MAP_ROUND;
        else if (kind == 2'd1 && index >= cfg_n) code = `CHV_WIN_ERR_MAP_INDEX;
        else if (kind == 2'd2 && 13'(index) >= 13'(cfg_m)) code = `CHV_WIN_ERR_MAP_INDEX;
        if (code != `CHV_WIN_ERR_NONE) begin
          entry = 13'(v);
          break;
        end
      end
    end
    return {entry, code};
  endfunction

  logic busy_refusal;
  logic check_owed;

  always_ff @(posedge clk) begin
    busy_refusal <= start_write && !idle;
  end

  logic [31:0] check_cycles;
  logic [ 7:0] want_code;
  logic [12:0] want_entry;
  logic [31:0] check_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_owed   <= 1'b0;
      check_cycles <= 32'd0;
    end else begin
      check_cycles <= check_cycles + 32'd1;
      if (start_write && idle) begin
        check_owed <= 1'b1;
        check_cycles <= 32'd1;
        {want_entry, want_code} <= expect_start();
        check_limit <= (32'(cfg_vars) + 32'd1) / 32'd2 + 32'd8;
      end else if (!checking && check_cycles >= 32'd2) begin
        check_owed <= 1'b0;
      end
    end
  end

  // quiet in reset and the cycle after
  quiet_after_reset :
  assert property (@(posedge clk) reset_edge |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !irq);

  // responses held until taken
  bvalid_holds :
  assert property (settled && s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  rvalid_holds :
  assert property (settled && s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // settings and map change only while idle
  setting_refused_when_busy :
  assert property (setting_write && !idle |-> wr_error);

  map_refused_when_busy :
  assert property (map_write && !idle |-> wr_error);

  settings_held_when_busy :
  assert property (settled && !idle |=> $stable(
      {cfg_m, cfg_n, cfg_w, cfg_c, cfg_vars, cfg_ref_mode, cfg_dec_base, cfg_timeout}
  ));

  map_port_while_idle :
  assert property (regs_map_en |-> seq_state == `CHV_WIN_STATE_IDLE);

  map_write_while_idle :
  assert property (regs_map_we |-> !checking);

  // start check
  check_from_idle :
  assert property (checking |-> seq_state == `CHV_WIN_STATE_IDLE);

  start_after_check :
  assert property (stream_start |-> checking && check_owed && want_code == `CHV_WIN_ERR_NONE);

  start_outcome :
  assert property (check_owed && (start_reg || refused_reg) && !busy_refusal |->
      start_code_reg == want_code && start_entry_reg == want_entry);

  busy_start_refused :
  assert property (start_write && !idle |=> refused_reg && start_code_reg == `CHV_WIN_ERR_BUSY);

  check_duration :
  assert property (check_owed |-> check_cycles <= check_limit);

  check_ends :
  assert property (check_owed && check_cycles == check_limit |-> start_reg || refused_reg);

  // A stop is requested in cycle p for a STOP performed while running. The request takes
  // effect only if the stream still runs in cycle p, which the sequencer's checker holds.
  wire stop_write = wr_en && wr_offset == `CHV_WIN_REG_STOP;

  stop_after_write :
  assert property (settled |-> stop_req == $past(
      stop_write && seq_state == `CHV_WIN_STATE_RUN
  ) && (!stop_req || $rose(
      s_axil_bvalid
  )));

  // interrupt
  irq_registered :
  assert property (settled |-> irq == $past(|(irq_status_reg & irq_enable_reg)));

  commit_sets_bits :
  assert property (cmt_done |=> irq_status_reg[`CHV_WIN_IRQ_COMMIT] &&
      (irq_status_reg[`CHV_WIN_IRQ_FAILED] || !$past(
      cmt_failed
  )) && (irq_status_reg[`CHV_WIN_IRQ_END] || !$past(
      cmt_final_sent
  )));

  events_set_bits :
  assert property ((refused_reg |=> irq_status_reg[`CHV_WIN_IRQ_START_REFUSED]) and
      (round_bad |=> irq_status_reg[`CHV_WIN_IRQ_BAD_ROUND]) and
      (res_stale |=> irq_status_reg[`CHV_WIN_IRQ_STALE]) and
      (round_dropped |=> irq_status_reg[`CHV_WIN_IRQ_DROPPED]) and
      (stream_start |=> irq_status_reg[`CHV_WIN_IRQ_STARTED]));

  // counters, a clear wins
  wire clear = wr_en && wr_offset == `CHV_WIN_REG_CNT_CLEAR;
  wire timeout_done = cmt_done && cmt_cause == `CHV_WIN_CAUSE_TIMEOUT;
  wire window_done = cmt_done && !cmt_header_only;
  wire failed_done = cmt_done && cmt_failed;

  // rounds and stale packets count in the cycle after their event, commit packets one cycle later
  rounds_counted :
  assert property (settled && !clear |=> cnt_rounds_reg == $past(
      cnt_rounds_reg
  ) + 32'($past(
      round_written
  )) && cnt_bad_reg == $past(
      cnt_bad_reg
  ) + 32'($past(
      round_bad
  )) && cnt_dropped_reg == $past(
      cnt_dropped_reg
  ) + 32'($past(
      round_dropped
  )) && cnt_stale_reg == $past(
      cnt_stale_reg
  ) + 32'($past(
      res_stale
  )));

  commits_counted :
  assert property (settled && $past(
      settled
  ) && !clear |=> cnt_windows_reg == $past(
      cnt_windows_reg
  ) + 32'($past(
      window_done, 2
  )) && cnt_failed_reg == $past(
      cnt_failed_reg
  ) + 32'($past(
      failed_done, 2
  )) && cnt_timeouts_reg == $past(
      cnt_timeouts_reg
  ) + 32'($past(
      timeout_done, 2
  )));

  counters_cleared :
  assert property (clear |=> cnt_rounds_reg == 0 && cnt_bad_reg == 0 && cnt_dropped_reg == 0 &&
      cnt_windows_reg == 0 && cnt_failed_reg == 0 && cnt_stale_reg == 0 && cnt_timeouts_reg == 0);

  covers_map_fault :
  cover property (refused_reg && start_code_reg >= `CHV_WIN_ERR_MAP_KIND);

  covers_busy :
  cover property (start_write && !idle);

  covers_unmapped_read :
  cover property (rd_en && rd_error);

endmodule

`default_nettype wire
