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
bmc: depth 16
cover: mode cover
cover: depth 52
timeout 240

[engines]
prove: smtbmc yices
pdr: abc pdr
bmc: abc bmc3
cover: smtbmc --nomem yices

[script]
prove: read_slang --single-unit -D CHV_OSD_FORMAL_FEW_CHECKS -I . chv_osd_formal_defs.vh chv_ram_1p.v chv_osd_elim.v chv_osd_elim_formal.sv --top chv_osd_elim_formal
bmc: read_slang --single-unit -D CHV_OSD_FORMAL_FEW_CHECKS -I . chv_osd_formal_defs.vh chv_ram_1p.v chv_osd_elim.v chv_osd_elim_formal.sv --top chv_osd_elim_formal
pdr: read_slang --single-unit -D CHV_OSD_FORMAL_FEW_CHECKS -D CHV_OSD_FORMAL_STATE_ONLY -I . chv_osd_formal_defs.vh chv_ram_1p.v chv_osd_elim.v chv_osd_elim_formal.sv --top chv_osd_elim_formal
cover: read_slang --single-unit -D CHV_OSD_FORMAL_FEW_CHECKS -D CHV_OSD_FORMAL_STATE_ONLY -I . chv_osd_formal_defs.vh chv_ram_1p.v chv_osd_elim.v chv_osd_elim_formal.sv --top chv_osd_elim_formal
prep -top chv_osd_elim_formal

[files]
rtl/chv_osd_defs.vh
formal/chv_osd_formal_defs.vh
rtl/chv_ram_1p.v
rtl/chv_osd_elim.v
formal/chv_osd_elim_formal.sv
