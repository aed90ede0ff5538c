rtl/cmg_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_barrier.sv
dv/barrier/tb_barrier.sv
