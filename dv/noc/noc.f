rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_noc_rr_arb.sv
rtl/cmg_noc_input.sv
rtl/cmg_noc_output.sv
rtl/cmg_noc_router.sv
rtl/cmg_noc_ni.sv
dv/common/cmg_noc_tb_pkg.sv
dv/noc/tb_noc_mesh.sv
dv/noc/tb_noc.sv
dv/formal/noc/cmg_noc_router_props.sv
