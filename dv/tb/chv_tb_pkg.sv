`include "chv_defs.vh"
`default_nettype none

package chv_tb_pkg;

  localparam int N_MAX = `CHV_N_MAX;
  localparam int M_MAX = `CHV_M_MAX;
  localparam int E_MAX = `CHV_E_MAX;
  localparam int LANES = `CHV_LANES;
  localparam int SNAPSHOTS = `CHV_SNAPSHOTS;
  localparam int W_MAX = `CHV_W_MAX;
  localparam int K_MAX = `CHV_K_MAX;
  localparam int HIST = `CHV_HIST;
  localparam int MAX_WEIGHT = `CHV_MAX_WEIGHT;
  localparam int MSG_MAX = `CHV_MSG_MAX;
  localparam int POST_MAX = `CHV_POST_MAX;
  localparam int JOBQ_DEPTH = `CHV_JOBQ_DEPTH;
  localparam int COMPLQ_DEPTH = `CHV_COMPLQ_DEPTH;

  // checks per row is not in the shared header
`ifdef CHV_SMALL
  localparam int CPW = 4;
  localparam string BUILD = "small";
`else
  localparam int CPW = 16;
  localparam string BUILD = "large";
`endif

  localparam int ST_SUCCESS = 0;
  localparam int ST_INVALID = 1;
  localparam int ST_ABORTED = 2;
  localparam int ST_REJECTED = 3;

  localparam byte ERR_NONE = `CHV_ERR_NONE;
  localparam byte ERR_NOT_COMMITTED = `CHV_ERR_NOT_COMMITTED;
  localparam byte ERR_SETTINGS = `CHV_ERR_SETTINGS;
  localparam byte ERR_SYND_LENGTH = `CHV_ERR_SYND_LENGTH;
  localparam byte ERR_SYND_MISSING = `CHV_ERR_SYND_MISSING;
  localparam byte ERR_SYND_TIMEOUT = `CHV_ERR_SYND_TIMEOUT;
  localparam byte ERR_DIMS = `CHV_ERR_DIMS;
  localparam byte ERR_WEIGHT = `CHV_ERR_WEIGHT;
  localparam byte ERR_ROW_OVERFLOW = `CHV_ERR_ROW_OVERFLOW;
  localparam byte ERR_CHECK_RANGE = `CHV_ERR_CHECK_RANGE;
  localparam byte ERR_CHECK_REPEAT = `CHV_ERR_CHECK_REPEAT;
  localparam byte ERR_VAR_RANGE = `CHV_ERR_VAR_RANGE;
  localparam byte ERR_BANK_CONFLICT = `CHV_ERR_BANK_CONFLICT;
  localparam byte ERR_LAYER_REPEAT = `CHV_ERR_LAYER_REPEAT;
  localparam byte ERR_EDGES = `CHV_ERR_EDGES;
  localparam byte ERR_CHECK_MISSING = `CHV_ERR_CHECK_MISSING;

  class chv_log;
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

  `include "chv_arith.svh"
  `include "chv_code.svh"
  `include "chv_txn.svh"
  `include "chv_model.svh"
  `include "chv_restore.svh"
  `include "chv_gen.svh"
  `include "chv_selftest.svh"
  `include "chv_drivers.svh"
  `include "chv_env.svh"
  `include "chv_tests.svh"
  `include "chv_directed_search.svh"
  `include "chv_directed_ports.svh"
  `include "chv_tests_search.svh"
  `include "chv_directed_exact.svh"
  `include "chv_directed_commit.svh"

endpackage

`default_nettype wire
