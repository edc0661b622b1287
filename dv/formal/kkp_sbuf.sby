[tasks]
bmc
status
pass
cover
prove
bound

[options]
bmc: mode bmc
bmc: depth 24
status: mode bmc
status: depth 24
pass: mode bmc
pass: depth 24
cover: mode cover
cover: depth 40
cover: vcd off
prove: mode prove
bound: mode prove
multiclock off

[engines]
bmc: smtbmc bitwuzla
status: smtbmc bitwuzla
pass: smtbmc bitwuzla
cover: smtbmc bitwuzla
prove: abc pdr
bound: abc pdr

[script]
bmc: read_slang -D FORMAL -D FV_RELEASE -I . kkp_sbuf_sched.v kkp_sbuf_order.v kkp_sbuf_rel.v kkp_sbuf_fv.sv --top kkp_sbuf_fv
status: read_slang -D FORMAL -D FV_STATUS -I . kkp_sbuf_sched.v kkp_sbuf_order.v kkp_sbuf_rel.v kkp_sbuf_fv.sv --top kkp_sbuf_fv
pass: read_slang -D FORMAL -D FV_PASS -I . kkp_sbuf_sched.v kkp_sbuf_order.v kkp_sbuf_rel.v kkp_sbuf_fv.sv --top kkp_sbuf_fv
cover: read_slang -D FORMAL -D FV_COVER -I . kkp_sbuf_sched.v kkp_sbuf_order.v kkp_sbuf_rel.v kkp_sbuf_fv.sv --top kkp_sbuf_fv
prove: read_slang -D FORMAL -I . kkp_sbuf_sched.v kkp_sbuf_order.v kkp_sbuf_rel.v kkp_sbuf_fv.sv --top kkp_sbuf_fv
~bound: prep -top kkp_sbuf_fv
bound: read_slang -I . kkp_sbuf_rel.v kkp_sbuf_rel_fv.sv --top kkp_sbuf_rel_fv
bound: prep -top kkp_sbuf_rel_fv

[files]
../../rtl/include/kkp_defs.vh
../../rtl/include/kkp_regs.vh
../../rtl/include/kkp_sbuf_pass.vh
../../rtl/sbuf/kkp_sbuf_sched.v
../../rtl/sbuf/kkp_sbuf_order.v
../../rtl/sbuf/kkp_sbuf_rel.v
kkp_sbuf_fv.sv
kkp_sbuf_rel_fv.sv
