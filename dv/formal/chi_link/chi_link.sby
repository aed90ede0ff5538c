[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --top chi_link_formal cmg_chi_pkg.sv cmg_chi_link_rx.sv cmg_chi_link_tx.sv cmg_chi_link.sv chi_link_formal.sv
prep -top chi_link_formal

[files]
rtl/cmg_chi_pkg.sv
rtl/cmg_chi_link_rx.sv
rtl/cmg_chi_link_tx.sv
rtl/cmg_chi_link.sv
dv/formal/chi_link/chi_link_formal.sv
