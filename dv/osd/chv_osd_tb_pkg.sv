`default_nettype none

`include "chv_osd_defs.vh"

package chv_osd_tb_pkg;

  localparam int N_MAX = `CHV_OSD_N_MAX;
  localparam int M_MAX = `CHV_OSD_M_MAX;
  localparam int E_MAX = `CHV_OSD_E_MAX;
  localparam int C_MAX = `CHV_OSD_C_MAX;
  localparam int R_MAX = `CHV_OSD_R_MAX;
  localparam int WEIGHT_MAX = `CHV_OSD_COL_WEIGHT_MAX;
  localparam int LAMBDA_MAX = `CHV_OSD_LAMBDA_MAX;
  localparam int CLEAR_CYCLES = M_MAX / 8;
  localparam int PTR_ENTRIES = N_MAX + 4;
`ifdef CHV_OSD_SMALL
  localparam string BUILD = "small";
`else
  localparam string BUILD = "large";
`endif

  localparam int ST_SUCCESS = 0;
  localparam int ST_UNCOVERED = 1;
  localparam int ST_UNSOLVABLE = 2;
  localparam int ST_INTERNAL = 3;
  localparam int ST_ABORTED = 4;
  localparam int ST_REJECTED = 5;

  localparam int ERR_NOT_COMMITTED = 'h01;
  localparam int ERR_SETTINGS = 'h02;
  localparam int ERR_SHORT = 'h03;
  localparam int ERR_LONG = 'h04;
  localparam int ERR_N_RANGE = 'h10;
  localparam int ERR_M_RANGE = 'h11;
  localparam int ERR_E_RANGE = 'h12;
  localparam int ERR_POINTER_ORDER = 'h13;
  localparam int ERR_POINTER_END = 'h14;
  localparam int ERR_WEIGHT = 'h15;
  localparam int ERR_CHECK_RANGE = 'h16;
  localparam int ERR_CHECK_REPEAT = 'h17;

  localparam int TABLE_NONE = 0;
  localparam int TABLE_CHECKING = 1;
  localparam int TABLE_COMMITTED = 2;
  localparam int TABLE_FAILED = 3;

  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_VERSION = 12'h004;
  localparam bit [11:0] REG_BUILD0 = 12'h008;
  localparam bit [11:0] REG_BUILD1 = 12'h00C;
  localparam bit [11:0] REG_BUILD2 = 12'h010;
  localparam bit [11:0] REG_TABLE_N = 12'h014;
  localparam bit [11:0] REG_TABLE_M = 12'h018;
  localparam bit [11:0] REG_TABLE_E = 12'h01C;
  localparam bit [11:0] REG_CONTROL = 12'h020;
  localparam bit [11:0] REG_TABLE_STATUS = 12'h024;
  localparam bit [11:0] REG_TABLE_ERR_LOC = 12'h028;
  localparam bit [11:0] REG_SETTINGS = 12'h02C;
  localparam bit [11:0] REG_STATUS = 12'h030;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h034;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h038;
  localparam bit [11:0] REG_CNT_JOBS_IN = 12'h040;
  localparam bit [11:0] REG_CNT_JOBS_OUT = 12'h044;
  localparam bit [11:0] REG_CNT_DRAINED = 12'h048;
  localparam bit [11:0] REG_CNT_FAILED = 12'h04C;
  localparam bit [11:0] REG_CNT_CLEAR = 12'h05C;

  class osd_log;
    static int errors;
    static int max_errors = 30;

    static function void error(string text);
      errors++;
      if (errors <= max_errors) $display("ERROR %0t: %s", $time, text);
    endfunction

    static function void info(string text);
      $display("%0t: %s", $time, text);
    endfunction
  endclass

  `include "chv_osd_model.svh"
  `include "chv_osd_drivers.svh"
  `include "chv_osd_env.svh"
  `include "chv_osd_tests.svh"

endpackage

`default_nettype wire
