+incdir+dv/common
rtl/cmg_pkg.sv
rtl/cmg_sync.sv
rtl/cmg_fifo.sv
rtl/cmg_ram_1r1w.sv
dv/macros/fakeregfile_128x64.sv
rtl/cmg_qlock_pkg.sv
rtl/cmg_qlock_queue.sv
rtl/cmg_qlock_decide.sv
rtl/cmg_qlock_home.sv
rtl/cmg_chi_pkg.sv
rtl/cmg_amo_pkg.sv
rtl/cmg_secded_enc.sv
rtl/cmg_secded_dec.sv
rtl/cmg_amo_alu.sv
rtl/cmg_amo_unit.sv
rtl/cmg_chi_link_rx.sv
rtl/cmg_chi_link_tx.sv
rtl/cmg_chi_link.sv
rtl/cmg_chi_port_decode.sv
rtl/cmg_chi_port_tracker.sv
rtl/cmg_chi_port_respond.sv
rtl/cmg_chi_port.sv
rtl/cmg_chi_port_top.sv
rtl/cmg_barrier.sv
rtl/cmg_slice_errors.sv
rtl/cmg_waiter_first.sv
rtl/cmg_waiter_answer.sv
rtl/cmg_waiter.sv
rtl/cmg_range_pkg.sv
rtl/cmg_range_count.sv
rtl/cmg_range_groups.sv
rtl/cmg_range_answers.sv
rtl/cmg_range_front.sv
rtl/cmg_range_compare.sv
rtl/cmg_range_entries.sv
rtl/cmg_range_home.sv
rtl/cmg_slice_local.sv
rtl/cmg_slice_merge.sv
rtl/cmg_slice_dispatch.sv
rtl/cmg_slice_events.sv
rtl/cmg_slice_amo_arb.sv
rtl/cmg_slice.sv
dv/qlock/tb_qlock.sv
dv/formal/qlock/cmg_qlock_home_props.sv
