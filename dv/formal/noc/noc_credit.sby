[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top noc_credit_formal cmg_pkg.sv cmg_fifo.sv cmg_noc_rr_arb.sv cmg_noc_input.sv cmg_noc_output.sv noc_credit_formal.sv
prep -top noc_credit_formal

[files]
rtl/cmg_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_noc_rr_arb.sv
rtl/cmg_noc_input.sv
rtl/cmg_noc_output.sv
dv/formal/noc/noc_credit_formal.sv
