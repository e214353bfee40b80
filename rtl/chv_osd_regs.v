`include "chv_osd_defs.vh"

module chv_osd_regs (
    input wire clk,
    input wire rst_n,

    // register port
    input  wire [`CHV_OSD_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                            s_axil_awvalid,
    output wire                            s_axil_awready,
    input  wire [                    31:0] s_axil_wdata,
    input  wire [                     3:0] s_axil_wstrb,
    input  wire                            s_axil_wvalid,
    output wire                            s_axil_wready,
    output wire [                     1:0] s_axil_bresp,
    output wire                            s_axil_bvalid,
    input  wire                            s_axil_bready,
    input  wire [`CHV_OSD_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                            s_axil_arvalid,
    output wire                            s_axil_arready,
    output wire [                    31:0] s_axil_rdata,
    output wire [                     1:0] s_axil_rresp,
    output wire                            s_axil_rvalid,
    input  wire                            s_axil_rready,

    // table
    output wire [`CHV_OSD_FIELD_W-1:0] table_n,
    output wire [`CHV_OSD_FIELD_W-1:0] table_m,
    output wire [`CHV_OSD_FIELD_W-1:0] table_e,
    output wire                        commit_req,
    input  wire [                 1:0] table_state,
    input  wire [  `CHV_OSD_ERR_W-1:0] table_error,
    input  wire [`CHV_OSD_FIELD_W-1:0] table_err_loc,
    input  wire                        table_refused,
    input  wire                        commit_done,
    input  wire                        commit_refused,

    // settings sampled by the intake
    output wire [`CHV_OSD_THRESH_W-1:0] set_threshold,
    output wire [ `CHV_OSD_LIMIT_W-1:0] set_col_limit,
    output wire [`CHV_OSD_LAMBDA_W-1:0] set_lambda,

    // job status
    output wire                         abort_req,
    input  wire                         abort_taken,
    input  wire                         core_busy,
    input  wire                         result_busy,
    input  wire [                  1:0] buffers_used,
    input  wire                         clear_done,
    input  wire                         first_beat,
    input  wire                         drained,
    input  wire                         result_done,
    input  wire [`CHV_OSD_STATUS_W-1:0] result_status,

    output wire irq
);

  localparam CNT_W = 32;
  localparam WDATA_W = 21;
  localparam REG_INDEX_W = `CHV_OSD_AXIL_ADDR_W - 2;

  localparam [15:0] N_MAX = `CHV_OSD_N_MAX;
  localparam [15:0] M_MAX = `CHV_OSD_M_MAX;
  localparam [15:0] E_MAX = `CHV_OSD_E_MAX;
  localparam [7:0] COL_WEIGHT_MAX = `CHV_OSD_COL_WEIGHT_MAX;
  localparam [7:0] LAMBDA_MAX = `CHV_OSD_LAMBDA_MAX;
  localparam [15:0] C_MAX = `CHV_OSD_C_MAX;
  localparam [15:0] R_MAX = `CHV_OSD_R_MAX;
  localparam [31:0] SETTINGS_RESET = `CHV_OSD_SETTINGS_RESET;

  // register file
  reg  [ `CHV_OSD_FIELD_W-1:0] table_n_reg;
  reg  [ `CHV_OSD_FIELD_W-1:0] table_m_reg;
  reg  [ `CHV_OSD_FIELD_W-1:0] table_e_reg;
  reg  [`CHV_OSD_THRESH_W-1:0] threshold_reg;
  reg  [ `CHV_OSD_LIMIT_W-1:0] col_limit_reg;
  reg  [`CHV_OSD_LAMBDA_W-1:0] lambda_reg;
  reg  [   `CHV_OSD_IRQ_W-1:0] irq_status_reg;
  reg  [   `CHV_OSD_IRQ_W-1:0] irq_enable_reg;
  reg                          abort_took_reg;
  reg                          irq_reg;

  // counters
  reg  [            CNT_W-1:0] cnt_jobs_in_reg;
  reg  [            CNT_W-1:0] cnt_jobs_out_reg;
  reg  [            CNT_W-1:0] cnt_drained_reg;
  reg  [            CNT_W-1:0] cnt_failed_reg;

  // s_axil front end, with the read or write a cycle after its grant
  wire                         unused_read_do;
  wire [      REG_INDEX_W-1:0] raddr;
  reg  [                 31:0] read_value;
  wire                         read_error;
  wire                         write_do;
  wire [      REG_INDEX_W-1:0] waddr;
  wire [          WDATA_W-1:0] wdata;
  wire                         write_error;

  chv_axil_slave #(
      .ADDR_W     (`CHV_OSD_AXIL_ADDR_W),
      .WDATA_W    (WDATA_W),
      .GRANT_STAGE(1)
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
      .rd_en         (unused_read_do),
      .rd_index      (raddr),
      .rd_data       (read_value),
      .rd_error      (read_error),
      .wr_en         (write_do),
      .wr_index      (waddr),
      .wr_data       (wdata),
      .wr_error      (write_error)
  );

  // address decode
  function automatic is_reg;
    input [REG_INDEX_W-1:0] index;
    input [`CHV_OSD_AXIL_ADDR_W-1:0] offset;
    begin
      is_reg = ({index, 2'b00} == offset);
    end
  endfunction

  function automatic is_mapped;
    input [REG_INDEX_W-1:0] index;
    begin
      is_mapped = ({index, 2'b00} <= `CHV_OSD_REG_IRQ_ENABLE) ||
          (({index, 2'b00} >= `CHV_OSD_REG_CNT_JOBS_IN) &&
           ({index, 2'b00} <= `CHV_OSD_REG_CNT_FAILED)) ||
          is_reg(index, `CHV_OSD_REG_CNT_CLEAR);
    end
  endfunction

  assign read_error  = ~is_mapped(raddr);
  assign write_error = ~is_mapped(waddr);

  // write strobes
  wire wr_table_n;
  wire wr_table_m;
  wire wr_table_e;
  wire wr_control;
  wire wr_settings;
  wire wr_irq_status;
  wire wr_irq_enable;
  wire wr_cnt_clear;

  assign wr_table_n = write_do & is_reg(waddr, `CHV_OSD_REG_TABLE_N);
  assign wr_table_m = write_do & is_reg(waddr, `CHV_OSD_REG_TABLE_M);
  assign wr_table_e = write_do & is_reg(waddr, `CHV_OSD_REG_TABLE_E);
  assign wr_control = write_do & is_reg(waddr, `CHV_OSD_REG_CONTROL);
  assign wr_settings = write_do & is_reg(waddr, `CHV_OSD_REG_SETTINGS);
  assign wr_irq_status = write_do & is_reg(waddr, `CHV_OSD_REG_IRQ_STATUS);
  assign wr_irq_enable = write_do & is_reg(waddr, `CHV_OSD_REG_IRQ_ENABLE);
  assign wr_cnt_clear = write_do & is_reg(waddr, `CHV_OSD_REG_CNT_CLEAR);

  // request pulses
  assign commit_req = wr_control & wdata[`CHV_OSD_CONTROL_COMMIT];
  assign abort_req = wr_control & wdata[`CHV_OSD_CONTROL_ABORT];

  assign table_n = table_n_reg;
  assign table_m = table_m_reg;
  assign table_e = table_e_reg;
  assign set_threshold = threshold_reg;
  assign set_col_limit = col_limit_reg;
  assign set_lambda = lambda_reg;

  // interrupt events
  wire [`CHV_OSD_IRQ_W-1:0] irq_set;
  wire                      result_failed;

  assign result_failed = result_done & (result_status != `CHV_OSD_ST_SUCCESS);

  assign irq_set[`CHV_OSD_IRQ_DONE] = result_done;
  assign irq_set[`CHV_OSD_IRQ_COMMIT] = commit_done;
  assign irq_set[`CHV_OSD_IRQ_ERROR] = result_failed;
  assign irq_set[`CHV_OSD_IRQ_REFUSED] = commit_refused;
  assign irq = irq_reg;

  // read data

  always @* begin
    read_value = 32'd0;
    case ({
      raddr, 2'b00
    })
      `CHV_OSD_REG_ID: read_value = `CHV_OSD_ID_VALUE;
      `CHV_OSD_REG_VERSION: read_value = `CHV_OSD_VERSION_VALUE;
      `CHV_OSD_REG_BUILD0: read_value = {M_MAX, N_MAX};
      `CHV_OSD_REG_BUILD1: read_value = {LAMBDA_MAX, COL_WEIGHT_MAX, E_MAX};
      `CHV_OSD_REG_BUILD2: read_value = {R_MAX, C_MAX};
      `CHV_OSD_REG_TABLE_N: read_value[`CHV_OSD_FIELD_W-1:0] = table_n_reg;
      `CHV_OSD_REG_TABLE_M: read_value[`CHV_OSD_FIELD_W-1:0] = table_m_reg;
      `CHV_OSD_REG_TABLE_E: read_value[`CHV_OSD_FIELD_W-1:0] = table_e_reg;
      `CHV_OSD_REG_TABLE_STATUS: begin
        read_value[`CHV_OSD_TABLE_STATUS_STATE_LSB+:`CHV_OSD_TABLE_STATUS_STATE_W] = table_state;
        read_value[`CHV_OSD_TABLE_STATUS_REFUSED] = table_refused;
        if (table_state != `CHV_OSD_TABLE_CHECKING) begin
          read_value[`CHV_OSD_TABLE_STATUS_ERR_LSB+:`CHV_OSD_ERR_W] = table_error;
        end
      end
      `CHV_OSD_REG_TABLE_ERR_LOC: read_value[`CHV_OSD_FIELD_W-1:0] = table_err_loc;
      `CHV_OSD_REG_SETTINGS: begin
        read_value[`CHV_OSD_SETTINGS_THRESH_LSB+:`CHV_OSD_THRESH_W] = threshold_reg;
        read_value[`CHV_OSD_SETTINGS_LIMIT_LSB+:`CHV_OSD_LIMIT_W]   = col_limit_reg;
        read_value[`CHV_OSD_SETTINGS_LAMBDA_LSB+:`CHV_OSD_LAMBDA_W] = lambda_reg;
      end
      `CHV_OSD_REG_STATUS: begin
        read_value[`CHV_OSD_STATUS_BUFFERS_LSB+:`CHV_OSD_STATUS_BUFFERS_W] = buffers_used;
        read_value[`CHV_OSD_STATUS_CORE_BUSY] = core_busy;
        read_value[`CHV_OSD_STATUS_RESULT_BUSY] = result_busy;
        read_value[`CHV_OSD_STATUS_MAP_CLEAR] = ~clear_done;
        read_value[`CHV_OSD_STATUS_ABORT_TOOK] = abort_took_reg;
      end
      `CHV_OSD_REG_IRQ_STATUS: read_value[`CHV_OSD_IRQ_W-1:0] = irq_status_reg;
      `CHV_OSD_REG_IRQ_ENABLE: read_value[`CHV_OSD_IRQ_W-1:0] = irq_enable_reg;
      `CHV_OSD_REG_CNT_JOBS_IN: read_value = cnt_jobs_in_reg;
      `CHV_OSD_REG_CNT_JOBS_OUT: read_value = cnt_jobs_out_reg;
      `CHV_OSD_REG_CNT_DRAINED: read_value = cnt_drained_reg;
      `CHV_OSD_REG_CNT_FAILED: read_value = cnt_failed_reg;
      default: read_value = 32'd0;
    endcase
  end

  // register file
  always @(posedge clk) begin
    if (!rst_n) begin
      table_n_reg <= {`CHV_OSD_FIELD_W{1'b0}};
      table_m_reg <= {`CHV_OSD_FIELD_W{1'b0}};
      table_e_reg <= {`CHV_OSD_FIELD_W{1'b0}};
      threshold_reg <= SETTINGS_RESET[`CHV_OSD_SETTINGS_THRESH_LSB+:`CHV_OSD_THRESH_W];
      col_limit_reg <= SETTINGS_RESET[`CHV_OSD_SETTINGS_LIMIT_LSB+:`CHV_OSD_LIMIT_W];
      lambda_reg <= SETTINGS_RESET[`CHV_OSD_SETTINGS_LAMBDA_LSB+:`CHV_OSD_LAMBDA_W];
      irq_enable_reg <= {`CHV_OSD_IRQ_W{1'b0}};
      abort_took_reg <= 1'b0;
    end else begin
      if (wr_table_n) begin
        table_n_reg <= wdata[`CHV_OSD_FIELD_W-1:0];
      end
      if (wr_table_m) begin
        table_m_reg <= wdata[`CHV_OSD_FIELD_W-1:0];
      end
      if (wr_table_e) begin
        table_e_reg <= wdata[`CHV_OSD_FIELD_W-1:0];
      end
      if (wr_settings) begin
        threshold_reg <= wdata[`CHV_OSD_SETTINGS_THRESH_LSB+:`CHV_OSD_THRESH_W];
        col_limit_reg <= wdata[`CHV_OSD_SETTINGS_LIMIT_LSB+:`CHV_OSD_LIMIT_W];
        lambda_reg <= wdata[`CHV_OSD_SETTINGS_LAMBDA_LSB+:`CHV_OSD_LAMBDA_W];
      end
      if (wr_irq_enable) begin
        irq_enable_reg <= wdata[`CHV_OSD_IRQ_W-1:0];
      end
      if (abort_req) begin
        abort_took_reg <= abort_taken;
      end
    end
  end

  // interrupt status, a new event wins over a clear
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {`CHV_OSD_IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~({`CHV_OSD_IRQ_W{wr_irq_status}} &
          wdata[`CHV_OSD_IRQ_W-1:0])) | irq_set;
      irq_reg <= |(irq_status_reg & irq_enable_reg);
    end
  end

  // counters, a clear wins over a count in the same cycle
  // the incremented values come from the registers alone and the handshakes only
  // select them, because first_beat and result_done arrive late from the ports
  wire [CNT_W-1:0] jobs_in_plus = cnt_jobs_in_reg + 1'b1;
  wire [CNT_W-1:0] jobs_out_plus = cnt_jobs_out_reg + 1'b1;
  wire [CNT_W-1:0] drained_plus = cnt_drained_reg + 1'b1;
  wire [CNT_W-1:0] failed_plus = cnt_failed_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || wr_cnt_clear) begin
      cnt_jobs_in_reg  <= {CNT_W{1'b0}};
      cnt_jobs_out_reg <= {CNT_W{1'b0}};
      cnt_drained_reg  <= {CNT_W{1'b0}};
      cnt_failed_reg   <= {CNT_W{1'b0}};
    end else begin
      if (first_beat) begin
        cnt_jobs_in_reg <= jobs_in_plus;
      end
      if (result_done) begin
        cnt_jobs_out_reg <= jobs_out_plus;
      end
      if (drained) begin
        cnt_drained_reg <= drained_plus;
      end
      if (result_failed) begin
        cnt_failed_reg <= failed_plus;
      end
    end
  end

endmodule
