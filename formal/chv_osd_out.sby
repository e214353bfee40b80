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
cover: depth 24
timeout 240

[engines]
prove: smtbmc yices
pdr: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
~pdr: read_slang --single-unit -I . chv_osd_formal_defs.vh chv_ram_1p.v chv_osd_walk.v chv_osd_out.v chv_osd_out_formal.sv --top chv_osd_out_formal
pdr: read_slang --single-unit -D CHV_OSD_FORMAL_STATE_ONLY -I . chv_osd_formal_defs.vh chv_ram_1p.v chv_osd_walk.v chv_osd_out.v chv_osd_out_formal.sv --top chv_osd_out_formal
prep -top chv_osd_out_formal

[files]
rtl/chv_osd_defs.vh
formal/chv_osd_formal_defs.vh
rtl/chv_ram_1p.v
rtl/chv_osd_walk.v
rtl/chv_osd_out.v
formal/chv_osd_out_formal.sv
