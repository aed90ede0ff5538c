+incdir+dv/common
rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_ram_1r1w.sv
dv/macros/fakeregfile_128x64.sv
rtl/cmg_waiter_first.sv
rtl/cmg_waiter_answer.sv
rtl/cmg_waiter.sv
dv/waiter/tb_waiter.sv
dv/waiter/cmg_waiter_props.sv
