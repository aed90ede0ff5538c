rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_chi_pkg.sv
rtl/cmg_sync.sv
rtl/cmg_rst_sync.sv
rtl/cmg_fifo.sv
rtl/cmg_chi_link_rx.sv
rtl/cmg_chi_link_tx.sv
rtl/cmg_chi_link.sv
rtl/cmg_chi_port_decode.sv
rtl/cmg_chi_port_tracker.sv
rtl/cmg_chi_port_respond.sv
rtl/cmg_chi_port.sv
rtl/cmg_chi_port_top.sv
dv/bfm/cmg_chi_partner.sv
dv/chi_port/tb_chi_port.sv
