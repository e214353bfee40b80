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
read_slang -D CHV_SMALL -I . chv_defs.vh chv_axil_slave.v chv_regs_q.v chv_regs_q_formal.sv --top chv_regs_q_formal
prep -top chv_regs_q_formal

[files]
rtl/chv_defs.vh
rtl/chv_axil_slave.v
rtl/chv_regs_q.v
formal/chv_regs_q_formal.sv
