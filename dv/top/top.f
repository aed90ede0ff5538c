-f dv/cmg_sim.f
+incdir+dv/top
+incdir+dv/model
dv/bfm/cmg_axi_master.sv
dv/bfm/cmg_apb_master.sv
dv/bfm/cmg_clk_ctrl.sv
dv/bfm/cmg_chi_partner.sv
dv/model/cmg_ref_model.sv
dv/top/tb_top.sv
