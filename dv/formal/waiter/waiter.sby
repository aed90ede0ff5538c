[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top waiter_formal cmg_pkg.sv cmg_fifo.sv cmg_ram_1r1w.sv cmg_waiter_first.sv cmg_waiter_answer.sv cmg_waiter.sv waiter_formal.sv
prep -top waiter_formal
memory_map
opt -fast

[files]
rtl/cmg_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_ram_1r1w.sv
rtl/cmg_waiter_first.sv
rtl/cmg_waiter_answer.sv
rtl/cmg_waiter.sv
dv/formal/waiter/waiter_formal.sv
