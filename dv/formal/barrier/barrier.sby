[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top barrier_formal cmg_pkg.sv cmg_fifo.sv cmg_ram_1r1w.sv cmg_barrier.sv barrier_formal.sv
prep -top barrier_formal
memory_map
opt -fast

[files]
rtl/cmg_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_ram_1r1w.sv
rtl/cmg_barrier.sv
dv/formal/barrier/barrier_formal.sv
