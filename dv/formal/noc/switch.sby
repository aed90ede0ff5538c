[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top switch_formal cmg_pkg.sv cmg_fifo.sv cmg_noc_rr_arb.sv cmg_noc_input.sv cmg_noc_output.sv cmg_noc_router.sv switch_formal.sv
prep -top switch_formal
memory_map
opt -fast

[files]
rtl/cmg_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_noc_rr_arb.sv
rtl/cmg_noc_input.sv
rtl/cmg_noc_output.sv
rtl/cmg_noc_router.sv
dv/formal/noc/switch_formal.sv
