[tasks]
prove
pdr
bmc
cover

[options]
prove: mode prove
prove: depth 8
pdr: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 32
timeout 240

[engines]
prove: smtbmc yices
pdr: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang --single-unit -I . chv_osd_formal_defs.vh chv_osd_walk.v chv_osd_select.v chv_osd_select_formal.sv --top chv_osd_select_formal
pdr: read_slang --single-unit -D CHV_OSD_FORMAL_NO_WALK_BOUND -I . chv_osd_formal_defs.vh chv_osd_walk.v chv_osd_select.v chv_osd_select_formal.sv --top chv_osd_select_formal
bmc: read_slang --single-unit -D CHV_OSD_FORMAL_NO_WALK_INDUCTION -I . chv_osd_formal_defs.vh chv_osd_walk.v chv_osd_select.v chv_osd_select_formal.sv --top chv_osd_select_formal
cover: read_slang --single-unit -D CHV_OSD_FORMAL_NO_WALK_INDUCTION -I . chv_osd_formal_defs.vh chv_osd_walk.v chv_osd_select.v chv_osd_select_formal.sv --top chv_osd_select_formal
prep -top chv_osd_select_formal

[files]
rtl/chv_osd_defs.vh
formal/chv_osd_formal_defs.vh
rtl/chv_osd_walk.v
rtl/chv_osd_select.v
formal/chv_osd_select_formal.sv
