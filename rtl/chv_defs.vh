`ifndef CHV_DEFS_VH
`define CHV_DEFS_VH

// build limits
`ifdef CHV_SMALL
`define CHV_N_MAX 1024
`define CHV_M_MAX 512
`define CHV_E_MAX 4096
`define CHV_LANES 16
`define CHV_SNAPSHOTS 2
`define CHV_W_MAX 512
`elsif CHV_REDUCED
// large datapath on the small limits, for layout only
`define CHV_N_MAX 1024
`define CHV_M_MAX 512
`define CHV_E_MAX 4096
`define CHV_LANES 64
`define CHV_SNAPSHOTS 4
`define CHV_W_MAX 80
`else
`define CHV_N_MAX 4096
`define CHV_M_MAX 2048
`define CHV_E_MAX 16384
`define CHV_LANES 64
`define CHV_SNAPSHOTS 4
`define CHV_W_MAX 320
`endif

// number formats
`define CHV_PRIOR_W 6
`define CHV_MSG_W 6
`define CHV_MAG_W 5
`define CHV_POST_W 8
`define CHV_Q_W 9
`define CHV_MSG_MAX 31
`define CHV_POST_MAX 127

// check descriptors
`define CHV_POS_W 4
`define CHV_WEIGHT_W 5
`define CHV_MAX_WEIGHT 16

// search
`define CHV_K_MAX 16
`define CHV_K_W 5
`define CHV_HIST 8
`define CHV_COUNT_W 4
`define CHV_DEPTH_W 3
`define CHV_LFSR_W 16
`define CHV_LFSR_TAPS 16'hB400

// jobs
`define CHV_TAG_W 8
`define CHV_ITER_W 8
`define CHV_BUDGET_W 16
`define CHV_U_W 16
`define CHV_SWEEPS_W 24
`define CHV_ERR_W 8
`define CHV_STATUS_W 4
`define CHV_JOBQ_DEPTH 4
`define CHV_COMPLQ_DEPTH 8
`define CHV_TIMEOUT_W 24

// stream formats
`define CHV_AXIS_USER_W 24
`define CHV_AXI_ID_W 4
`define CHV_AXI_ADDR_W 20
`define CHV_AXIL_ADDR_W 12

// job status
`define CHV_ST_SUCCESS 4'd0
`define CHV_ST_INVALID 4'd1
`define CHV_ST_ABORTED 4'd2
`define CHV_ST_REJECTED 4'd3

// error codes
`define CHV_ERR_NONE 8'h00
`define CHV_ERR_NOT_COMMITTED 8'h01
`define CHV_ERR_SETTINGS 8'h02
`define CHV_ERR_SYND_LENGTH 8'h03
`define CHV_ERR_SYND_MISSING 8'h04
`define CHV_ERR_SYND_TIMEOUT 8'h05
`define CHV_ERR_DIMS 8'h10
`define CHV_ERR_WEIGHT 8'h11
`define CHV_ERR_ROW_OVERFLOW 8'h12
`define CHV_ERR_CHECK_RANGE 8'h13
`define CHV_ERR_CHECK_REPEAT 8'h14
`define CHV_ERR_VAR_RANGE 8'h15
`define CHV_ERR_BANK_CONFLICT 8'h16
`define CHV_ERR_LAYER_REPEAT 8'h17
`define CHV_ERR_EDGES 8'h18
`define CHV_ERR_CHECK_MISSING 8'h19

// code commit state
`define CHV_CODE_NONE 2'd0
`define CHV_CODE_CHECKING 2'd1
`define CHV_CODE_COMMITTED 2'd2
`define CHV_CODE_FAILED 2'd3

// normalization codes
`define CHV_NORM_1 2'd0
`define CHV_NORM_7_8 2'd1
`define CHV_NORM_3_4 2'd2
`define CHV_NORM_5_8 2'd3

// s_axil register offsets
`define CHV_REG_ID 12'h000
`define CHV_REG_BUILD0 12'h004
`define CHV_REG_BUILD1 12'h008
`define CHV_REG_BUILD2 12'h00C
`define CHV_REG_CODE_N 12'h010
`define CHV_REG_CODE_M 12'h014
`define CHV_REG_CODE_COMMIT 12'h018
`define CHV_REG_CODE_STATUS 12'h01C
`define CHV_REG_CODE_ERR_LOC 12'h020
`define CHV_REG_JOB_ITER 12'h030
`define CHV_REG_JOB_SEARCH 12'h034
`define CHV_REG_JOB_BUDGET 12'h038
`define CHV_REG_JOB_MISC 12'h03C
`define CHV_REG_JOB_SEED 12'h040
`define CHV_REG_JOB_SUBMIT 12'h044
`define CHV_REG_ABORT 12'h048
`define CHV_REG_SYND_TIMEOUT 12'h04C
`define CHV_REG_STATUS 12'h050
`define CHV_REG_IRQ_STATUS 12'h054
`define CHV_REG_IRQ_ENABLE 12'h058
`define CHV_REG_COMPL 12'h05C
`define CHV_REG_CNT_JOBS 12'h060
`define CHV_REG_CNT_FAILED 12'h064
`define CHV_REG_CNT_STRAY 12'h068
`define CHV_REG_CNT_REFUSED 12'h06C
`define CHV_REG_PERF_SWEEPS 12'h070
`define CHV_REG_PERF_CYCLES 12'h074
`define CHV_REG_PERF_SLOTS 12'h078
`define CHV_REG_CNT_CLEAR 12'h07C

`define CHV_ID_VALUE 32'h43485642

// interrupt status bits
`define CHV_IRQ_DONE 0
`define CHV_IRQ_COMMIT 1
`define CHV_IRQ_ERROR 2
`define CHV_IRQ_REFUSED 3
`define CHV_IRQ_COMPL_OVF 4
`define CHV_IRQ_W 5

// s_axi memory map
`define CHV_AXI_TABLE_BASE 20'h00000
`define CHV_AXI_PRIOR0_BASE 20'h80000
`define CHV_AXI_PRIOR1_BASE 20'h90000

// fixed cycles of the cycle bound: IC = 2W + IC_FIXED, final pass and decision W + FINAL_FIXED
`ifdef CHV_SMALL
`define CHV_IC_FIXED 27
`define CHV_FINAL_FIXED 27
`else
`define CHV_IC_FIXED 29
`define CHV_FINAL_FIXED 29
`endif
`define CHV_RC_FIXED 4

`endif
