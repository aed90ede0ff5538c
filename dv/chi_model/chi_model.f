rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
+incdir+dv/model
dv/model/cmg_ref_model.sv
dv/chi_model/tb_chi_model.sv
