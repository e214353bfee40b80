`default_nettype none

`include "chv_win_defs.vh"

package chv_win_tb_pkg;

  localparam int M_ROUND_MAX = `CHV_WIN_M_ROUND_MAX;
  localparam int N_FRAME_MAX = `CHV_WIN_N_FRAME_MAX;
  localparam int W_MAX = `CHV_WIN_W_MAX;
  localparam int CHECKS_MAX = `CHV_WIN_CHECKS_MAX;
  localparam int VARS_MAX = `CHV_WIN_VARS_MAX;
  localparam int SLOTS = `CHV_WIN_SLOTS;
  localparam int FRAME_WORDS = N_FRAME_MAX / 32;
  localparam int WIN_FIXED = `CHV_WIN_FIXED;
`ifdef CHV_WIN_SMALL
  localparam string BUILD = "small";
`else
  localparam string BUILD = "large";
`endif

  localparam int ST_IDLE = 0;
  localparam int ST_CHECK = 1;
  localparam int ST_RUN = 2;
  localparam int ST_STOP = 3;

  localparam int ERR_NONE = 'h00;
  localparam int ERR_BUSY = 'h01;
  localparam int ERR_M_RANGE = 'h02;
  localparam int ERR_N_RANGE = 'h03;
  localparam int ERR_W_RANGE = 'h04;
  localparam int ERR_C_RANGE = 'h05;
  localparam int ERR_CHECKS_RANGE = 'h06;
  localparam int ERR_VARS_RANGE = 'h07;
  localparam int ERR_TIMEOUT_ZERO = 'h08;
  localparam int ERR_MAP_NOT_LOADED = 'h09;
  localparam int ERR_MAP_KIND = 'h0A;
  localparam int ERR_MAP_ROUND = 'h0B;
  localparam int ERR_MAP_INDEX = 'h0C;

  localparam int CAUSE_NONE = 0;
  localparam int CAUSE_REJECTED = 1;
  localparam int CAUSE_NO_CORRECTION = 2;
  localparam int CAUSE_RESULT_FORMAT = 3;
  localparam int CAUSE_SUBMIT_ERROR = 4;
  localparam int CAUSE_TIMEOUT = 5;

  localparam int KIND_NONE = 0;
  localparam int KIND_DATA = 1;
  localparam int KIND_MEAS = 2;
  localparam int KIND_ILLEGAL = 3;

  localparam int IRQ_COMMIT = 0;
  localparam int IRQ_FAILED = 1;
  localparam int IRQ_END = 2;
  localparam int IRQ_START_REFUSED = 3;
  localparam int IRQ_BAD_ROUND = 4;
  localparam int IRQ_STALE = 5;
  localparam int IRQ_DROPPED = 6;
  localparam int IRQ_STARTED = 7;

  localparam bit [14:0] REG_ID = 15'h000;
  localparam bit [14:0] REG_BUILD0 = 15'h004;
  localparam bit [14:0] REG_BUILD1 = 15'h008;
  localparam bit [14:0] REG_BUILD2 = 15'h00C;
  localparam bit [14:0] REG_CFG_M = 15'h010;
  localparam bit [14:0] REG_CFG_N = 15'h014;
  localparam bit [14:0] REG_CFG_WINDOW = 15'h018;
  localparam bit [14:0] REG_CFG_VARS = 15'h01C;
  localparam bit [14:0] REG_CFG_MODE = 15'h020;
  localparam bit [14:0] REG_DEC_BASE = 15'h024;
  localparam bit [14:0] REG_RESULT_TIMEOUT = 15'h028;
  localparam bit [14:0] REG_START = 15'h02C;
  localparam bit [14:0] REG_STOP = 15'h030;
  localparam bit [14:0] REG_STATUS = 15'h034;
  localparam bit [14:0] REG_START_ERROR = 15'h038;
  localparam bit [14:0] REG_IRQ_STATUS = 15'h03C;
  localparam bit [14:0] REG_IRQ_ENABLE = 15'h040;
  localparam bit [14:0] REG_ROUNDS_IN = 15'h044;
  localparam bit [14:0] REG_ROUNDS_DONE = 15'h048;
  localparam bit [14:0] REG_CNT_ROUNDS = 15'h04C;
  localparam bit [14:0] REG_CNT_BAD = 15'h050;
  localparam bit [14:0] REG_CNT_DROPPED = 15'h054;
  localparam bit [14:0] REG_CNT_WINDOWS = 15'h058;
  localparam bit [14:0] REG_CNT_FAILED = 15'h05C;
  localparam bit [14:0] REG_CNT_STALE = 15'h060;
  localparam bit [14:0] REG_CNT_TIMEOUTS = 15'h064;
  localparam bit [14:0] REG_CNT_CLEAR = 15'h068;
  localparam bit [14:0] FRAME_BASE = 15'h400;
  localparam bit [14:0] MAP_BASE = 15'h4000;

  localparam bit [31:0] DEC_SUBMIT = 32'h044;
  localparam bit [31:0] DEC_ABORT = 32'h048;

  class win_log;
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

  function automatic int ceil64(int value);
    return (value + 63) / 64;
  endfunction

  function automatic bit [31:0] map_entry(int kind, int round, int index);
    return {4'd0, 12'(index), 4'd0, 4'(round), 6'd0, 2'(kind)};
  endfunction

  `include "chv_win_model.svh"
  `include "chv_win_drivers.svh"
  `include "chv_win_env.svh"
  `include "chv_win_tests.svh"

endpackage

`default_nettype wire
