rtl/cmg_pkg.sv
rtl/cmg_sync.sv
rtl/cmg_rst_sync.sv
rtl/cmg_fifo.sv
rtl/cmg_ram_1r1w.sv
rtl/cmg_noc_rr_arb.sv
rtl/cmg_noc_input.sv
rtl/cmg_noc_output.sv
rtl/cmg_noc_router.sv
rtl/cmg_noc_ni.sv
rtl/cmg_axi_sub.sv
rtl/cmg_gate_ctl.sv
rtl/cmg_agent_msg.sv
rtl/cmg_agent_next.sv
rtl/cmg_agent_regs.sv
rtl/cmg_agent_window.sv
rtl/cmg_recovery.sv
rtl/cmg_agent_core.sv
rtl/cmg_tile_agent.sv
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
rtl/cmg_qlock_pkg.sv
rtl/cmg_qlock_queue.sv
rtl/cmg_qlock_decide.sv
rtl/cmg_qlock_home.sv
rtl/cmg_slice_dispatch.sv
rtl/cmg_slice_events.sv
rtl/cmg_slice_amo_arb.sv
rtl/cmg_slice.sv
rtl/cmg_csr.sv
rtl/cmg_recovery_log.sv
rtl/cmg_top.sv
rtl/cmg_small.sv
rtl/cmg_large.sv
