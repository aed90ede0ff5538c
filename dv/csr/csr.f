rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_sync.sv
rtl/cmg_rst_sync.sv
rtl/cmg_csr.sv
rtl/cmg_recovery_log.sv
dv/csr/tb_cmg_csr.sv
