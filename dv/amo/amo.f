+incdir+dv/common
rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_amo_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_ram_1r1w.sv
dv/macros/fakeregfile_128x64.sv
rtl/cmg_secded_enc.sv
rtl/cmg_secded_dec.sv
rtl/cmg_amo_alu.sv
rtl/cmg_amo_unit.sv
dv/amo/tb_amo.sv
dv/amo/cmg_amo_unit_props.sv
