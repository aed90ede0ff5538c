rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_axi_sub.sv
rtl/cmg_gate_ctl.sv
dv/front/front_clock_model.sv
dv/front/front_tb.sv
