#!/usr/bin/env bash
# the draws behind mutants.tsv, in order; a later draw only adds rows
set -euo pipefail
cd "$(dirname "$0")/../.."
draw=dv/mutants/draw.sh
$draw 101 tile_agent agent_core_random_s1 2 2 rtl/cmg_agent_window.sv rtl/cmg_agent_next.sv rtl/cmg_agent_msg.sv rtl/cmg_agent_queue.sv rtl/cmg_agent_core.sv
$draw 102 tile_agent front_random_1 1 1 rtl/cmg_axi_sub.sv rtl/cmg_axi_sub_fifo.sv
$draw 103 gate_ctl front_gate_completion 1 0 rtl/cmg_gate_ctl.sv
$draw 104 recovery agent_core_reset_release 0 1 rtl/cmg_recovery.sv
$draw 105 noc_router noc_small_random_1 2 1 rtl/cmg_noc_router.sv rtl/cmg_noc_input.sv rtl/cmg_noc_output.sv rtl/cmg_noc_rr_arb.sv rtl/cmg_fifo.sv
$draw 106 noc_ni noc_small_random_1 1 1 rtl/cmg_noc_ni.sv
$draw 107 qlock_home qlock_random 2 1 rtl/cmg_qlock_home.sv rtl/cmg_ram_1r1w.sv rtl/cmg_slice.sv rtl/cmg_slice_fifo.sv rtl/cmg_slice_merge.sv rtl/cmg_slice_local.sv
$draw 108 csr csr_small_registers 1 1 rtl/cmg_csr.sv rtl/cmg_recovery_log.sv
# M17 was pointed at csr_small_errlog before any run, because its line is in the error log
$draw 109 amo_unit amo_ecc_random 1 2 rtl/cmg_amo_unit.sv rtl/cmg_amo_alu.sv rtl/cmg_secded_enc.sv rtl/cmg_secded_dec.sv
$draw 110 waiter waiter_random 1 2 rtl/cmg_waiter.sv rtl/cmg_waiter_first.sv rtl/cmg_waiter_answer.sv
$draw 111 barrier barrier_random 0 2 rtl/cmg_barrier.sv
$draw 112 range_home range_random 2 2 rtl/cmg_range_home.sv rtl/cmg_range_groups.sv
# shared and exclusive queue locks: lines changed since release 1.0 only. cmg_recovery did not
# change, so its planned control row is drawn from the NEXT registers' reset handling instead.
export DRAW_SINCE=1687799
$draw 201 tile_agent agent_core_rw_random 2 2 rtl/cmg_agent_next.sv rtl/cmg_agent_window.sv rtl/cmg_agent_msg.sv rtl/cmg_agent_core.sv
$draw 202 tile_agent agent_core_rw_reset 1 0 rtl/cmg_agent_next.sv
$draw 203 qlock_home qlock_rw_random 2 2 rtl/cmg_qlock_home.sv rtl/cmg_qlock_decide.sv rtl/cmg_qlock_queue.sv rtl/cmg_slice_dispatch.sv
# The changed lines of cmg_csr and cmg_slice_events are case items, strobe assigns and an
# assertion that no operator of the list changes, so the planned csr data row has no line.
# CHI link layer, a new unit: every line of its three files
unset DRAW_SINCE
$draw 301 chi_link chi_link_random 2 1 rtl/cmg_chi_link.sv rtl/cmg_chi_link_rx.sv rtl/cmg_chi_link_tx.sv
# CHI port, a new unit: every line of its files
$draw 302 chi_port chi_port_random 2 2 rtl/cmg_chi_port.sv rtl/cmg_chi_port_decode.sv rtl/cmg_chi_port_tracker.sv rtl/cmg_chi_port_respond.sv
# CHI port in both builds, drawn from the lines changed since the port's first layout
export DRAW_SINCE=be1fa1b
$draw 401 amo_unit amo_chi_ecc 1 0 rtl/cmg_amo_unit.sv
$draw 402 chi_port chi_port_refused 0 1 rtl/cmg_chi_port_respond.sv rtl/cmg_chi_port_top.sv
# The lines of cmg_csr changed for CHI_OP and CHI_ERR are case items and strobe assigns that
# no operator of the list alters, and its new comparisons are in assertions, so the planned
# csr row has no line.
# The slice has no bench of its own, so its rows run on top_small, against the CHI replay that
# sends tile ADDs and CHI reads to one slice's AMO unit at once.
$draw 403 slice top_murphi_chi_gen_not_checked 1 1 rtl/cmg_slice.sv
# M49 and M50 were pointed at other tests before their first run in make mutants. M50 survives
# the replay above, which has at most two CHI operations open at a time. It gives the CHI port
# the AMO unit whenever both wait, and top_chi_chi_rst, with a CHI stream beside tile AMOs on
# slice 0, fails the slice's assertion that the two sources alternate. M49 holds the port's
# drain after chi_rst_ni, so no REQ credit is ever given. The replay fails on it only after
# 2,000 cycles, and top_chi_latency when its first request is not done in 400.
# M22 to M24 moved from waiter_random to tests of the reduced waiter bench, and M36 to M39
# from qlock_rw_random to qlock_reduced_rw_random. The same RTL lines run there, and each
# row fails in the same way: M22, M36 and M39 on the same assertion, M37 on the same
# forward-order check, and M23, M24 and M38 on the watchdog, which the reduced benches
# reach in about a tenth of the cpu time (M23 12 s instead of 240 s).
