[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top amo_formal cmg_pkg.sv cmg_amo_pkg.sv cmg_fifo.sv cmg_ram_1r1w_row0.sv cmg_secded_enc.sv cmg_secded_dec.sv cmg_amo_alu.sv cmg_amo_unit.sv amo_formal.sv
prep -top amo_formal
memory_map
opt -fast

[files]
rtl/cmg_pkg.sv
rtl/cmg_amo_pkg.sv
rtl/cmg_fifo.sv
dv/formal/cmg_ram_1r1w_row0.sv
rtl/cmg_secded_enc.sv
rtl/cmg_secded_dec.sv
rtl/cmg_amo_alu.sv
rtl/cmg_amo_unit.sv
dv/formal/amo/amo_formal.sv
