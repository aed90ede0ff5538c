[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D HELD_OVERLAP --top range_formal cmg_pkg.sv cmg_fifo.sv cmg_range_pkg.sv cmg_range_count.sv cmg_range_groups.sv cmg_range_answers.sv cmg_range_front.sv cmg_range_compare.sv cmg_range_entries.sv cmg_range_home.sv range_formal.sv
prep -flatten -top range_formal
memory_map
setundef -zero -init
opt

[files]
rtl/cmg_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_range_pkg.sv
rtl/cmg_range_count.sv
rtl/cmg_range_groups.sv
rtl/cmg_range_answers.sv
rtl/cmg_range_front.sv
rtl/cmg_range_compare.sv
rtl/cmg_range_entries.sv
rtl/cmg_range_home.sv
dv/formal/range/range_formal.sv
