+incdir+dv/common
rtl/cmg_pkg.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_fifo.sv
rtl/cmg_range_pkg.sv
rtl/cmg_range_count.sv
rtl/cmg_range_groups.sv
rtl/cmg_range_answers.sv
rtl/cmg_range_front.sv
rtl/cmg_range_compare.sv
rtl/cmg_range_entries.sv
rtl/cmg_range_home.sv
dv/range/tb_range.sv
dv/range/cmg_range_home_props.sv
