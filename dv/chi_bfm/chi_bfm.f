rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
dv/bfm/cmg_chi_partner.sv
dv/chi_bfm/tb_chi_bfm_sub.sv
dv/chi_bfm/tb_chi_bfm.sv
