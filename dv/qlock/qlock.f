rtl/cmg_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_ram_1r1w.sv
dv/macros/fakeregfile_128x64.sv
rtl/cmg_qlock_home.sv
rtl/cmg_slice_local.sv
rtl/cmg_slice_merge.sv
rtl/cmg_slice.sv
dv/qlock/tb_qlock.sv
