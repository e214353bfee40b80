// derived widths, included inside a module body after its parameters
// every module gets the whole set and uses only part of it
/* verilator lint_off UNUSEDPARAM */
localparam VAR_W = $clog2(N_MAX);
localparam N_W = $clog2(N_MAX + 1);
localparam CHK_W = $clog2(M_MAX);
localparam M_W = $clog2(M_MAX + 1);
localparam E_W = $clog2(E_MAX + 1);
localparam ROW_W = $clog2(W_MAX);
localparam W_W = $clog2(W_MAX + 1);
localparam CPW = LANES / 4;
localparam DESC_W = $clog2(CPW);
localparam BANK_W = $clog2(LANES);
localparam BROWS = N_MAX / LANES;
localparam BROW_W = $clog2(BROWS);
localparam SYND_WORDS = M_MAX / 64;
localparam SYND_WORD_W = $clog2(SYND_WORDS);
localparam CORR_WORDS = N_MAX / 64;
localparam CORR_WORD_W = $clog2(CORR_WORDS);
localparam SNAP_W = (SNAPSHOTS > 1) ? $clog2(SNAPSHOTS) : 1;
localparam CS_DESC_W = 2 * `CHV_MAG_W + `CHV_POS_W;
localparam CS_ROW_W = LANES + CPW * CS_DESC_W;
/* verilator lint_on UNUSEDPARAM */
