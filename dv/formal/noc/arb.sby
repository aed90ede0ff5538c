[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top arb_formal cmg_noc_rr_arb.sv arb_formal.sv
prep -top arb_formal

[files]
rtl/cmg_noc_rr_arb.sv
dv/formal/noc/arb_formal.sv
