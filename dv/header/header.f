rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
dv/header/tb_header.sv
dv/header/header_check.c
