`include "chv_win_defs.vh"

module chv_win_regs (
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

    // settings and stream control
    output wire [      `CHV_WIN_M_W-1:0] cfg_m,
    output wire [      `CHV_WIN_N_W-1:0] cfg_n,
    output wire [      `CHV_WIN_W_W-1:0] cfg_w,
    output wire [      `CHV_WIN_W_W-1:0] cfg_c,
    output wire [   `CHV_WIN_VARS_W-1:0] cfg_vars,
    output wire                          cfg_ref_mode,
    output wire [                  31:0] cfg_dec_base,
    output wire [`CHV_WIN_TIMEOUT_W-1:0] cfg_timeout,
    output wire                          checking,
    output wire                          stream_start,
    output wire                          stop_req,
    input  wire [  `CHV_WIN_STATE_W-1:0] seq_state,

    // status sources
    input wire [`CHV_WIN_ROUND_W-1:0] t0,
    input wire [`CHV_WIN_ROUND_W-1:0] rounds_in,
    input wire                        last_received,
    input wire [  `CHV_WIN_TAG_W-1:0] next_tag,
    input wire                        job_outstanding,
    input wire                        build_busy,
    input wire                        round_written,
    input wire                        round_bad,
    input wire                        round_dropped,
    input wire                        res_stale,
    input wire                        cmt_done,
    input wire                        cmt_failed,
    input wire                        cmt_final_sent,
    input wire                        cmt_header_only,
    input wire [`CHV_WIN_CAUSE_W-1:0] cmt_cause,

    // frame reads
    output wire [`CHV_WIN_FRAME_WORD_W-1:0] frame_word_index,
    input  wire [                     31:0] frame_word,

    // map port while idle
    output wire                           regs_map_en,
    output wire                           regs_map_we,
    output wire [`CHV_WIN_MAP_ADDR_W-1:0] regs_map_addr,
    output wire [                   63:0] regs_map_wdata,
    output wire [                   63:0] regs_map_wmask,
    input  wire [                   63:0] map_rd_data,

    output wire irq
);

  localparam ADDR_W = `CHV_WIN_AXIL_ADDR_W;
  localparam INDEX_W = ADDR_W - 2;
  localparam CNT_W = `CHV_WIN_CNT_W;
  localparam M_W = `CHV_WIN_M_W;
  localparam N_W = `CHV_WIN_N_W;
  localparam W_W = `CHV_WIN_W_W;
  localparam VARS_W = `CHV_WIN_VARS_W;
  localparam TIMEOUT_W = `CHV_WIN_TIMEOUT_W;
  localparam IRQ_W = `CHV_WIN_IRQ_W;
  localparam MAP_ADDR_W = `CHV_WIN_MAP_ADDR_W;
  localparam VAR_W = `CHV_WIN_VAR_W;
  localparam FRAME_WORD_W = `CHV_WIN_FRAME_WORD_W;
  localparam ENTRY_W = 13;

  localparam [15:0] M_ROUND_MAX = `CHV_WIN_M_ROUND_MAX;
  localparam [15:0] N_FRAME_MAX = `CHV_WIN_N_FRAME_MAX;
  localparam [7:0] W_MAX = `CHV_WIN_W_MAX;
  localparam [15:0] CHECKS_MAX = `CHV_WIN_CHECKS_MAX;
  localparam [15:0] VARS_MAX = `CHV_WIN_VARS_MAX;
  localparam [7:0] SLOTS = `CHV_WIN_SLOTS;
  localparam [M_W-1:0] M_LIMIT = `CHV_WIN_M_ROUND_MAX;
  localparam [N_W-1:0] N_LIMIT = `CHV_WIN_N_FRAME_MAX;
  localparam [W_W-1:0] W_LIMIT = `CHV_WIN_W_MAX;
  localparam [VARS_W-1:0] VARS_LIMIT = `CHV_WIN_VARS_MAX;

  // windows, with one bit more so that the map's end fits
  localparam [ADDR_W-1:0] FRAME_BASE = `CHV_WIN_FRAME_BASE;
  localparam [ADDR_W-1:0] MAP_BASE = `CHV_WIN_MAP_BASE;
  localparam [INDEX_W:0] FRAME_FIRST = {1'b0, FRAME_BASE[ADDR_W-1:2]};
  localparam [INDEX_W:0] FRAME_END = FRAME_FIRST + `CHV_WIN_FRAME_WORDS;
  localparam [INDEX_W:0] MAP_FIRST = {1'b0, MAP_BASE[ADDR_W-1:2]};
  localparam [INDEX_W:0] MAP_END = MAP_FIRST + `CHV_WIN_VARS_MAX;

  // start check states
  localparam [2:0] CK_IDLE = 3'd0;
  localparam [2:0] CK_SETTINGS = 3'd1;
  localparam [2:0] CK_WALK = 3'd2;
  localparam [2:0] CK_START = 3'd3;

  // register port
  wire               rd_en;
  wire [INDEX_W-1:0] rd_index;
  reg  [       31:0] rd_data;
  wire               rd_error;
  wire               wr_en;
  wire [INDEX_W-1:0] wr_index;
  wire [       31:0] wr_data;
  wire               wr_error;

  chv_axil_slave #(
      .ADDR_W (ADDR_W),
      .WDATA_W(32)
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .rd_en         (rd_en),
      .rd_index      (rd_index),
      .rd_data       (rd_data),
      .rd_error      (rd_error),
      .wr_en         (wr_en),
      .wr_index      (wr_index),
      .wr_data       (wr_data),
      .wr_error      (wr_error)
  );

  // settings
  reg  [       M_W-1:0] cfg_m_reg;
  reg  [       N_W-1:0] cfg_n_reg;
  reg  [       W_W-1:0] cfg_w_reg;
  reg  [       W_W-1:0] cfg_c_reg;
  reg  [    VARS_W-1:0] cfg_vars_reg;
  reg                   cfg_ref_mode_reg;
  reg  [          31:0] cfg_dec_base_reg;
  reg  [ TIMEOUT_W-1:0] cfg_timeout_reg;
  reg                   map_loaded_reg;

  // start check
  reg  [           2:0] check_reg;
  reg  [MAP_ADDR_W-1:0] walk_addr_reg;
  reg  [  MAP_ADDR_W:0] walk_left_reg;
  reg                   decode_reg;
  reg  [MAP_ADDR_W-1:0] decode_addr_reg;
  reg                   fault_reg;
  reg  [           7:0] fault_code_reg;
  reg  [   ENTRY_W-1:0] fault_entry_reg;
  reg                   start_reg;
  reg                   refused_reg;
  reg  [           7:0] start_code_reg;
  reg  [   ENTRY_W-1:0] start_entry_reg;
  reg                   stop_reg;

  // map writes
  reg                   map_we_reg;
  reg  [MAP_ADDR_W-1:0] map_addr_reg;
  reg  [          31:0] map_data_reg;
  reg                   map_half_reg;

  // interrupt and counters
  reg  [     IRQ_W-1:0] irq_status_reg;
  reg  [     IRQ_W-1:0] irq_enable_reg;
  reg                   irq_reg;
  reg  [     CNT_W-1:0] cnt_rounds_reg;
  reg  [     CNT_W-1:0] cnt_bad_reg;
  reg  [     CNT_W-1:0] cnt_dropped_reg;
  reg  [     CNT_W-1:0] cnt_windows_reg;
  reg  [     CNT_W-1:0] cnt_failed_reg;
  reg  [     CNT_W-1:0] cnt_stale_reg;
  reg  [     CNT_W-1:0] cnt_timeouts_reg;

  wire                  idle = (seq_state == `CHV_WIN_STATE_IDLE) & (check_reg == CK_IDLE);

  // address decode
  function automatic is_reg;
    input [INDEX_W-1:0] index;
    input [ADDR_W-1:0] offset;
    begin
      is_reg = ({index, 2'b00} == offset);
    end
  endfunction

  function automatic in_regs;
    input [INDEX_W-1:0] index;
    begin
      in_regs = ({index, 2'b00} <= `CHV_WIN_REG_CNT_CLEAR);
    end
  endfunction

  function automatic in_frame;
    input [INDEX_W-1:0] index;
    begin
      in_frame = ({1'b0, index} >= FRAME_FIRST) && ({1'b0, index} < FRAME_END);
    end
  endfunction

  function automatic in_map;
    input [INDEX_W-1:0] index;
    begin
      in_map = ({1'b0, index} >= MAP_FIRST) && ({1'b0, index} < MAP_END);
    end
  endfunction

  function automatic is_setting;
    input [INDEX_W-1:0] index;
    begin
      is_setting = ({index, 2'b00} >= `CHV_WIN_REG_CFG_M) &&
          ({index, 2'b00} <= `CHV_WIN_REG_RESULT_TIMEOUT);
    end
  endfunction

  // write strobes
  wire wr_settings = wr_en & is_setting(wr_index) & idle;
  wire wr_cfg_m = wr_settings & is_reg(wr_index, `CHV_WIN_REG_CFG_M);
  wire wr_cfg_n = wr_settings & is_reg(wr_index, `CHV_WIN_REG_CFG_N);
  wire wr_cfg_window = wr_settings & is_reg(wr_index, `CHV_WIN_REG_CFG_WINDOW);
  wire wr_cfg_vars = wr_settings & is_reg(wr_index, `CHV_WIN_REG_CFG_VARS);
  wire wr_cfg_mode = wr_settings & is_reg(wr_index, `CHV_WIN_REG_CFG_MODE);
  wire wr_dec_base = wr_settings & is_reg(wr_index, `CHV_WIN_REG_DEC_BASE);
  wire wr_timeout = wr_settings & is_reg(wr_index, `CHV_WIN_REG_RESULT_TIMEOUT);
  wire wr_start = wr_en & is_reg(wr_index, `CHV_WIN_REG_START);
  wire wr_stop = wr_en & is_reg(wr_index, `CHV_WIN_REG_STOP);
  wire wr_irq_status = wr_en & is_reg(wr_index, `CHV_WIN_REG_IRQ_STATUS);
  wire wr_irq_enable = wr_en & is_reg(wr_index, `CHV_WIN_REG_IRQ_ENABLE);
  wire wr_cnt_clear = wr_en & is_reg(wr_index, `CHV_WIN_REG_CNT_CLEAR);
  wire wr_map = wr_en & in_map(wr_index) & idle;

  assign wr_error = ~(in_regs(
      wr_index
  ) | in_frame(
      wr_index
  ) | in_map(
      wr_index
  )) | ((is_setting(
      wr_index
  ) | in_map(
      wr_index
  )) & ~idle);

  // settings, written only while idle
  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_m_reg <= {M_W{1'b0}};
      cfg_n_reg <= {N_W{1'b0}};
      cfg_w_reg <= {W_W{1'b0}};
      cfg_c_reg <= {W_W{1'b0}};
      cfg_vars_reg <= {VARS_W{1'b0}};
      cfg_ref_mode_reg <= 1'b0;
      cfg_dec_base_reg <= 32'd0;
      cfg_timeout_reg <= `CHV_WIN_TIMEOUT_RESET;
    end else begin
      if (wr_cfg_m) begin
        cfg_m_reg <= wr_data[M_W-1:0];
      end
      if (wr_cfg_n) begin
        cfg_n_reg <= wr_data[N_W-1:0];
      end
      if (wr_cfg_window) begin
        cfg_w_reg <= wr_data[W_W-1:0];
        cfg_c_reg <= wr_data[8+:W_W];
      end
      if (wr_cfg_vars) begin
        cfg_vars_reg <= wr_data[VARS_W-1:0];
      end
      if (wr_cfg_mode) begin
        cfg_ref_mode_reg <= wr_data[0];
      end
      if (wr_dec_base) begin
        cfg_dec_base_reg <= wr_data;
      end
      if (wr_timeout) begin
        cfg_timeout_reg <= wr_data[TIMEOUT_W-1:0];
      end
    end
  end

  // map writes, one cycle after the register write
  wire [VAR_W-1:0] wr_entry = wr_index[VAR_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      map_we_reg <= 1'b0;
      map_loaded_reg <= 1'b0;
    end else begin
      map_we_reg <= wr_map;
      if (wr_map) begin
        map_loaded_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (wr_map) begin
      map_addr_reg <= wr_entry[VAR_W-1:1];
      map_half_reg <= wr_entry[0];
      map_data_reg <= wr_data;
    end
  end

  // settings faults in code order
  wire [15:0] window_checks = cfg_w_reg * cfg_m_reg;
  reg  [ 7:0] settings_code;

  always @* begin
    if ((cfg_m_reg == {M_W{1'b0}}) || (cfg_m_reg > M_LIMIT)) begin
      settings_code = `CHV_WIN_ERR_M_RANGE;
    end else if ((cfg_n_reg == {N_W{1'b0}}) || (cfg_n_reg > N_LIMIT)) begin
      settings_code = `CHV_WIN_ERR_N_RANGE;
    end else if ((cfg_w_reg == {W_W{1'b0}}) || (cfg_w_reg > W_LIMIT)) begin
      settings_code = `CHV_WIN_ERR_W_RANGE;
    end else if ((cfg_c_reg == {W_W{1'b0}}) || (cfg_c_reg > cfg_w_reg)) begin
      settings_code = `CHV_WIN_ERR_C_RANGE;
    end else if (window_checks > CHECKS_MAX) begin
      settings_code = `CHV_WIN_ERR_CHECKS_RANGE;
    end else if ((cfg_vars_reg == {VARS_W{1'b0}}) || (cfg_vars_reg > VARS_LIMIT)) begin
      settings_code = `CHV_WIN_ERR_VARS_RANGE;
    end else if (cfg_timeout_reg == {TIMEOUT_W{1'b0}}) begin
      settings_code = `CHV_WIN_ERR_TIMEOUT_ZERO;
    end else if (!map_loaded_reg) begin
      settings_code = `CHV_WIN_ERR_MAP_NOT_LOADED;
    end else begin
      settings_code = `CHV_WIN_ERR_NONE;
    end
  end

  // map entry faults, kind before round before index
  function automatic [7:0] entry_code;
    input [`CHV_WIN_KIND_W-1:0] kind;
    input [`CHV_WIN_MAP_ROUND_W-1:0] round;
    input [`CHV_WIN_MAP_INDEX_W-1:0] index;
    input [W_W-1:0] window;
    input [N_W-1:0] qubits;
    input [M_W-1:0] checks;
    begin
      entry_code = `CHV_WIN_ERR_NONE;
      if (kind == `CHV_WIN_KIND_ILLEGAL) begin
        entry_code = `CHV_WIN_ERR_MAP_KIND;
      end else if (kind != `CHV_WIN_KIND_NONE && {1'b0, round} >= window) begin
        entry_code = `CHV_WIN_ERR_MAP_ROUND;
      end else if (kind == `CHV_WIN_KIND_DATA && index >= qubits) begin
        entry_code = `CHV_WIN_ERR_MAP_INDEX;
      end else if (kind == `CHV_WIN_KIND_MEAS && {1'b0, index} >= {2'b00, checks}) begin
        entry_code = `CHV_WIN_ERR_MAP_INDEX;
      end
    end
  endfunction

  wire [31:0] low_word = map_rd_data[31:0];
  wire [31:0] high_word = map_rd_data[63:32];
  wire [7:0] low_code = entry_code(
      low_word[`CHV_WIN_KIND_LSB+:`CHV_WIN_KIND_W],
      low_word[`CHV_WIN_MAP_ROUND_LSB+:`CHV_WIN_MAP_ROUND_W],
      low_word[`CHV_WIN_MAP_INDEX_LSB+:`CHV_WIN_MAP_INDEX_W],
      cfg_w_reg,
      cfg_n_reg,
      cfg_m_reg
  );
  wire [7:0] high_code = entry_code(
      high_word[`CHV_WIN_KIND_LSB+:`CHV_WIN_KIND_W],
      high_word[`CHV_WIN_MAP_ROUND_LSB+:`CHV_WIN_MAP_ROUND_W],
      high_word[`CHV_WIN_MAP_INDEX_LSB+:`CHV_WIN_MAP_INDEX_W],
      cfg_w_reg,
      cfg_n_reg,
      cfg_m_reg
  );

  // map fields that the check ignores
  wire unused_fields = ^{low_word[31:28], low_word[15:12], low_word[7:2], high_word[31:28],
      high_word[15:12], high_word[7:2]};
  wire [ENTRY_W-1:0] low_entry = {{(ENTRY_W - MAP_ADDR_W - 1) {1'b0}}, decode_addr_reg, 1'b0};
  wire [ENTRY_W-1:0] high_entry = {{(ENTRY_W - MAP_ADDR_W - 1) {1'b0}}, decode_addr_reg, 1'b1};
  wire high_used = (high_entry < cfg_vars_reg);

  wire [MAP_ADDR_W:0] walk_words = cfg_vars_reg[MAP_ADDR_W+1:1] + {{MAP_ADDR_W{1'b0}}, cfg_vars_reg[0]};
  wire walk_end = fault_reg | (walk_left_reg == {(MAP_ADDR_W + 1) {1'b0}}) & ~decode_reg;
  wire walk_read = (check_reg == CK_WALK) & ~walk_end & (walk_left_reg != {(MAP_ADDR_W + 1) {1'b0}});
  wire check_end = (check_reg == CK_SETTINGS) & (settings_code != `CHV_WIN_ERR_NONE) |
      (check_reg == CK_WALK) & walk_end;

  // start check and walk
  always @(posedge clk) begin
    if (!rst_n) begin
      check_reg <= CK_IDLE;
      walk_addr_reg <= {MAP_ADDR_W{1'b0}};
      walk_left_reg <= {(MAP_ADDR_W + 1) {1'b0}};
      decode_reg <= 1'b0;
      decode_addr_reg <= {MAP_ADDR_W{1'b0}};
      fault_reg <= 1'b0;
      fault_code_reg <= `CHV_WIN_ERR_NONE;
      fault_entry_reg <= {ENTRY_W{1'b0}};
      start_reg <= 1'b0;
      refused_reg <= 1'b0;
      start_code_reg <= `CHV_WIN_ERR_NONE;
      start_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      start_reg   <= 1'b0;
      refused_reg <= 1'b0;
      decode_reg  <= 1'b0;

      case (check_reg)
        CK_IDLE: begin
          if (wr_start && idle) begin
            check_reg <= CK_SETTINGS;
          end
        end
        CK_SETTINGS: begin
          fault_reg <= 1'b0;
          walk_addr_reg <= {MAP_ADDR_W{1'b0}};
          walk_left_reg <= walk_words;
          if (settings_code != `CHV_WIN_ERR_NONE) begin
            check_reg <= CK_IDLE;
          end else begin
            check_reg <= CK_WALK;
          end
        end
        CK_WALK: begin
          if (walk_end) begin
            check_reg <= fault_reg ? CK_IDLE : CK_START;
          end else if (walk_read) begin
            decode_reg <= 1'b1;
            decode_addr_reg <= walk_addr_reg;
            walk_addr_reg <= walk_addr_reg + 1'b1;
            walk_left_reg <= walk_left_reg - 1'b1;
          end
          if (decode_reg && !fault_reg) begin
            if (low_code != `CHV_WIN_ERR_NONE) begin
              fault_reg <= 1'b1;
              fault_code_reg <= low_code;
              fault_entry_reg <= low_entry;
            end else if (high_used && high_code != `CHV_WIN_ERR_NONE) begin
              fault_reg <= 1'b1;
              fault_code_reg <= high_code;
              fault_entry_reg <= high_entry;
            end
          end
        end
        default: begin
          check_reg <= CK_IDLE;
        end
      endcase

      if (check_end) begin
        if (check_reg == CK_SETTINGS) begin
          refused_reg <= 1'b1;
          start_code_reg <= settings_code;
          start_entry_reg <= {ENTRY_W{1'b0}};
        end else if (fault_reg) begin
          refused_reg <= 1'b1;
          start_code_reg <= fault_code_reg;
          start_entry_reg <= fault_entry_reg;
        end else begin
          start_reg <= 1'b1;
          start_code_reg <= `CHV_WIN_ERR_NONE;
          start_entry_reg <= {ENTRY_W{1'b0}};
        end
      end

      // a start while busy is refused at once, and is the last request when a check ends with it
      if (wr_start && !idle) begin
        refused_reg <= 1'b1;
        start_code_reg <= `CHV_WIN_ERR_BUSY;
        start_entry_reg <= {ENTRY_W{1'b0}};
      end
    end
  end

  // the walk reads the map while idle, host writes go in between checks
  assign regs_map_en = map_we_reg | walk_read;
  assign regs_map_we = map_we_reg;
  assign regs_map_addr = map_we_reg ? map_addr_reg : walk_addr_reg;
  assign regs_map_wdata = {map_data_reg, map_data_reg};
  assign regs_map_wmask = map_half_reg ? {32'hFFFF_FFFF, 32'd0} : {32'd0, 32'hFFFF_FFFF};

  // stop request in cycle p, for a STOP performed while running
  always @(posedge clk) begin
    if (!rst_n) begin
      stop_reg <= 1'b0;
    end else begin
      stop_reg <= wr_stop & (seq_state == `CHV_WIN_STATE_RUN);
    end
  end

  // interrupt status, an event wins over a clear
  wire [IRQ_W-1:0] irq_set;

  assign irq_set[`CHV_WIN_IRQ_COMMIT] = cmt_done;
  assign irq_set[`CHV_WIN_IRQ_FAILED] = cmt_done & cmt_failed;
  assign irq_set[`CHV_WIN_IRQ_END] = cmt_done & cmt_final_sent;
  assign irq_set[`CHV_WIN_IRQ_START_REFUSED] = refused_reg;
  assign irq_set[`CHV_WIN_IRQ_BAD_ROUND] = round_bad;
  assign irq_set[`CHV_WIN_IRQ_STALE] = res_stale;
  assign irq_set[`CHV_WIN_IRQ_DROPPED] = round_dropped;
  assign irq_set[`CHV_WIN_IRQ_STARTED] = start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~({IRQ_W{wr_irq_status}} & wr_data[IRQ_W-1:0])) | irq_set;
      if (wr_irq_enable) begin
        irq_enable_reg <= wr_data[IRQ_W-1:0];
      end
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // counters, a clear wins over a count
  // The commit events come late in their cycle from m_axis_commit_tready, so
  // they are counted one cycle after the packet's last beat.
  reg count_window;
  reg count_failed;
  reg count_timeout;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_window  <= 1'b0;
      count_failed  <= 1'b0;
      count_timeout <= 1'b0;
    end else begin
      count_window  <= cmt_done & ~cmt_header_only;
      count_failed  <= cmt_done & cmt_failed;
      count_timeout <= cmt_done & (cmt_cause == `CHV_WIN_CAUSE_TIMEOUT);
    end
  end

  // incremented values
  wire [CNT_W-1:0] rounds_plus = cnt_rounds_reg + 1'b1;
  wire [CNT_W-1:0] bad_plus = cnt_bad_reg + 1'b1;
  wire [CNT_W-1:0] dropped_plus = cnt_dropped_reg + 1'b1;
  wire [CNT_W-1:0] windows_plus = cnt_windows_reg + 1'b1;
  wire [CNT_W-1:0] failed_plus = cnt_failed_reg + 1'b1;
  wire [CNT_W-1:0] stale_plus = cnt_stale_reg + 1'b1;
  wire [CNT_W-1:0] timeouts_plus = cnt_timeouts_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || wr_cnt_clear) begin
      cnt_rounds_reg <= {CNT_W{1'b0}};
      cnt_bad_reg <= {CNT_W{1'b0}};
      cnt_dropped_reg <= {CNT_W{1'b0}};
      cnt_windows_reg <= {CNT_W{1'b0}};
      cnt_failed_reg <= {CNT_W{1'b0}};
      cnt_stale_reg <= {CNT_W{1'b0}};
      cnt_timeouts_reg <= {CNT_W{1'b0}};
    end else begin
      if (round_written) begin
        cnt_rounds_reg <= rounds_plus;
      end
      if (round_bad) begin
        cnt_bad_reg <= bad_plus;
      end
      if (round_dropped) begin
        cnt_dropped_reg <= dropped_plus;
      end
      if (count_window) begin
        cnt_windows_reg <= windows_plus;
      end
      if (count_failed) begin
        cnt_failed_reg <= failed_plus;
      end
      if (res_stale) begin
        cnt_stale_reg <= stale_plus;
      end
      if (count_timeout) begin
        cnt_timeouts_reg <= timeouts_plus;
      end
    end
  end

  // read data
  wire [`CHV_WIN_STATE_W-1:0] status_state = idle ? `CHV_WIN_STATE_IDLE :
      (check_reg != CK_IDLE) ? `CHV_WIN_STATE_CHECK : seq_state;
  // the ring is dropped when the stream ends, so an idle manager reports no slot in use
  wire [`CHV_WIN_SLOT_COUNT_W-1:0] slots_used = rounds_in[`CHV_WIN_SLOT_COUNT_W-1:0] -
      t0[`CHV_WIN_SLOT_COUNT_W-1:0];

  assign frame_word_index = rd_index[FRAME_WORD_W-1:0];
  assign rd_error = ~(in_regs(rd_index) | in_frame(rd_index) | in_map(rd_index));

  always @* begin
    rd_data = 32'd0;
    if (in_frame(rd_index)) begin
      rd_data = frame_word;
    end else begin
      case ({
        rd_index, 2'b00
      })
        `CHV_WIN_REG_ID: rd_data = `CHV_WIN_ID_VALUE;
        `CHV_WIN_REG_BUILD0: rd_data = {N_FRAME_MAX, M_ROUND_MAX};
        `CHV_WIN_REG_BUILD1: rd_data = {SLOTS, W_MAX, VARS_MAX};
        `CHV_WIN_REG_BUILD2: rd_data = {16'd0, CHECKS_MAX};
        `CHV_WIN_REG_CFG_M: rd_data[M_W-1:0] = cfg_m_reg;
        `CHV_WIN_REG_CFG_N: rd_data[N_W-1:0] = cfg_n_reg;
        `CHV_WIN_REG_CFG_WINDOW: begin
          rd_data[W_W-1:0] = cfg_w_reg;
          rd_data[8+:W_W]  = cfg_c_reg;
        end
        `CHV_WIN_REG_CFG_VARS: rd_data[VARS_W-1:0] = cfg_vars_reg;
        `CHV_WIN_REG_CFG_MODE: rd_data[0] = cfg_ref_mode_reg;
        `CHV_WIN_REG_DEC_BASE: rd_data = cfg_dec_base_reg;
        `CHV_WIN_REG_RESULT_TIMEOUT: rd_data[TIMEOUT_W-1:0] = cfg_timeout_reg;
        `CHV_WIN_REG_STATUS: begin
          rd_data[1:0] = status_state;
          rd_data[2]   = job_outstanding;
          rd_data[3]   = last_received;
          rd_data[4]   = build_busy;
          if (seq_state != `CHV_WIN_STATE_IDLE) begin
            rd_data[8+:`CHV_WIN_SLOT_COUNT_W] = slots_used;
          end
          rd_data[23:16] = next_tag;
        end
        `CHV_WIN_REG_START_ERROR: begin
          rd_data[7:0] = start_code_reg;
          rd_data[16+:ENTRY_W] = start_entry_reg;
        end
        `CHV_WIN_REG_IRQ_STATUS: rd_data[IRQ_W-1:0] = irq_status_reg;
        `CHV_WIN_REG_IRQ_ENABLE: rd_data[IRQ_W-1:0] = irq_enable_reg;
        `CHV_WIN_REG_ROUNDS_IN: rd_data = rounds_in;
        `CHV_WIN_REG_ROUNDS_DONE: rd_data = t0;
        `CHV_WIN_REG_CNT_ROUNDS: rd_data = cnt_rounds_reg;
        `CHV_WIN_REG_CNT_BAD: rd_data = cnt_bad_reg;
        `CHV_WIN_REG_CNT_DROPPED: rd_data = cnt_dropped_reg;
        `CHV_WIN_REG_CNT_WINDOWS: rd_data = cnt_windows_reg;
        `CHV_WIN_REG_CNT_FAILED: rd_data = cnt_failed_reg;
        `CHV_WIN_REG_CNT_STALE: rd_data = cnt_stale_reg;
        `CHV_WIN_REG_CNT_TIMEOUTS: rd_data = cnt_timeouts_reg;
        default: rd_data = 32'd0;
      endcase
    end
  end

  // the register port reads data only in the rd_en cycle
  wire unused_read;

  assign unused_read = rd_en;

  assign cfg_m = cfg_m_reg;
  assign cfg_n = cfg_n_reg;
  assign cfg_w = cfg_w_reg;
  assign cfg_c = cfg_c_reg;
  assign cfg_vars = cfg_vars_reg;
  assign cfg_ref_mode = cfg_ref_mode_reg;
  assign cfg_dec_base = cfg_dec_base_reg;
  assign cfg_timeout = cfg_timeout_reg;
  assign checking = (check_reg != CK_IDLE);
  assign stream_start = start_reg;
  assign stop_req = stop_reg;
  assign irq = irq_reg;

endmodule
