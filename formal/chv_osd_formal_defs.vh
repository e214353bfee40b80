`include "chv_osd_defs.vh"

// proof limits, read ahead of the units with --single-unit so that the units' own include of
// the shared header is skipped by its guard and they see these values
`undef CHV_OSD_N_MAX
`undef CHV_OSD_M_MAX
`undef CHV_OSD_E_MAX
`undef CHV_OSD_C_MAX
`undef CHV_OSD_R_MAX
`undef CHV_OSD_VAR_W
`undef CHV_OSD_N_W
`undef CHV_OSD_CHK_W
`undef CHV_OSD_M_W
`undef CHV_OSD_E_W
`undef CHV_OSD_COL_W
`undef CHV_OSD_C_W
`undef CHV_OSD_ROW_W
`undef CHV_OSD_R_W
`undef CHV_OSD_GROUPS
`undef CHV_OSD_TREE_LEVELS
`undef CHV_OSD_PTR_BANK_WORDS
`undef CHV_OSD_PTR_BANK_W
`undef CHV_OSD_CHK_WORDS
`undef CHV_OSD_CHK_WORD_W
`undef CHV_OSD_MAP_WORDS
`undef CHV_OSD_MAP_WORD_W
`undef CHV_OSD_SOFT_WORDS
`undef CHV_OSD_SOFT_WORD_W
`undef CHV_OSD_HARD_WORDS
`undef CHV_OSD_HARD_WORD_W
`undef CHV_OSD_SYND_WORDS
`undef CHV_OSD_SYND_WORD_W
`undef CHV_OSD_HIST_W

`define CHV_OSD_N_MAX 128
`ifdef CHV_OSD_FORMAL_FEW_CHECKS
`define CHV_OSD_M_MAX 32
`define CHV_OSD_CHK_W 5
`define CHV_OSD_M_W 6
`define CHV_OSD_MAP_WORDS 4
`define CHV_OSD_MAP_WORD_W 2
`else
`define CHV_OSD_M_MAX 128
`define CHV_OSD_CHK_W 7
`define CHV_OSD_M_W 8
`define CHV_OSD_MAP_WORDS 16
`define CHV_OSD_MAP_WORD_W 4
`endif
`define CHV_OSD_E_MAX 64
`define CHV_OSD_C_MAX 4
`define CHV_OSD_R_MAX 16
`define CHV_OSD_VAR_W 7
`define CHV_OSD_N_W 8
`define CHV_OSD_E_W 7
`define CHV_OSD_COL_W 2
`define CHV_OSD_C_W 3
`define CHV_OSD_ROW_W 4
`define CHV_OSD_R_W 5
`define CHV_OSD_GROUPS 1
`define CHV_OSD_TREE_LEVELS 4
`define CHV_OSD_PTR_BANK_WORDS 16
`define CHV_OSD_PTR_BANK_W 4
`define CHV_OSD_CHK_WORDS 16
`define CHV_OSD_CHK_WORD_W 4
`define CHV_OSD_SOFT_WORDS 16
`define CHV_OSD_SOFT_WORD_W 4
`define CHV_OSD_HARD_WORDS 2
`define CHV_OSD_HARD_WORD_W 1
`define CHV_OSD_SYND_WORDS 2
`define CHV_OSD_SYND_WORD_W 1
`define CHV_OSD_HIST_W `CHV_OSD_N_W
