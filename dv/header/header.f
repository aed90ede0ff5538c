rtl/cmg_pkg.sv
dv/header/tb_header.sv
dv/header/header_check.c
