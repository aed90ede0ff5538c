rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_chi_pkg.sv
rtl/cmg_chi_link_rx.sv
rtl/cmg_chi_link_tx.sv
rtl/cmg_chi_link.sv
dv/chi_link/tb_chi_link.sv
