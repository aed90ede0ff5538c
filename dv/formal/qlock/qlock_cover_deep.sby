[options]
mode cover
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D QLOCK_COVER -D QLOCK_COVER_DEEP --top qlock_formal cmg_pkg.sv cmg_qlock_pkg.sv cmg_ram_1r1w_row0.sv cmg_qlock_queue.sv cmg_qlock_decide.sv cmg_qlock_home.sv qlock_formal.sv
prep -top qlock_formal
memory_map
opt -fast

[files]
rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
dv/formal/cmg_ram_1r1w_row0.sv
rtl/cmg_qlock_queue.sv
rtl/cmg_qlock_decide.sv
rtl/cmg_qlock_home.sv
dv/formal/qlock/qlock_formal.sv
