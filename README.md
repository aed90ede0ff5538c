# Camiguin-SYNC

Camiguin-SYNC is a distributed hardware synchronization subsystem for the
tiles of a many-core mesh, written in SystemVerilog. Every tile reaches it
through a 4 KiB command page on its own AXI4 port, home slices on the same
mesh serialize the work, and a blocked core is clock-gated through a
handshake with its clock controller and woken in hardware. A lock handoff
goes from tile to tile in one message and never passes the home.

```
        tile t                                   node with a home slice
  +------------------+                        +---------------------------+
  | AXI4 --> cmg_tile_agent                   |  cmg_slice                |
  |  wait_req/ack   (windows, NEXT regs,      |   dispatch -> cmg_qlock_home
  |  wake, irq       recovery, gate ctl)      |   (256 x 4 lock table in  |
  |        |  req / rsp out, fwd / rsp in     |    fakeregfile macros)    |
  |   cmg_noc_ni                              |   merge    <- other units |
  |        |                                  |   cmg_noc_ni (2 endpoints)|
  |   cmg_noc_router ==== XY mesh, 3 VCs ==== cmg_noc_router            |
  +------------------+                        +---------------------------+

  APB4 --> cmg_csr (registers, counters) <-- cmg_recovery_log (error log)
```

The Camiguin-SYNC interface specification (`doc/interface.rst`) defines
what is seen at the ports and registers. The Camiguin-SYNC microarchitecture
manual (`doc/microarchitecture.rst`) describes the units, messages and
budgets, the Camiguin-SYNC design review (`doc/design_review.rst`) keeps the
faults found in the plan and the tests and runs that check them, and the
Camiguin-SYNC verification plan (`doc/verification.rst`) describes the
testbenches, proofs and models. The C register header `include/cmg_sync.h`
covers the APB registers and the command page.

## Builds

| build | top | tiles | mesh | home slices |
|---|---|---|---|---|
| small | `cmg_small` | 16 | 4x4 | 2 |
| large | `cmg_large` | 64 | 8x8 | 8 |

Both are `cmg_top` with one of the two presets of the configuration struct
`cmg_cfg_t` in `rtl/cmg_pkg.sv`, which also holds every home-unit size (range
entries, held and open limits and group slots per domain, waiter entries,
barriers, lock-table sets and ways, and sync memory words). A third preset,
`CmgCfgReduced`, has the small mesh with reduced home units and serves the
unit layouts, the formal proofs and one top-level testbench. It is not
shipped. The RTL file list is `rtl/cmg.f`, and
simulation adds the macro model with `dv/cmg_sim.f`.

## Features in this release

- FIFO queue locks on both builds: acquire, release, release with clear
  poison, a TAIL per lock at its home and a NEXT register per waiter, direct
  tile-to-tile handoff, NACK and retry when a lock-table set is full,
  poisoned locks, and a clearing sweep of the lock tables after reset.
- Shared and exclusive (reader-writer) queue locks: LOCK_ACQ data[48]
  acquires shared, consecutive readers in the queue hold together, groups are
  granted in the order the home accepts their ACQs, a writer hands the lock
  to the first reader of a group and each reader to the next directly, and
  the home counts a group's releases and grants the writer behind it. STATUS
  bit 6 shows a shared hold, a reset reader releases without poison, and
  ACQ_SHARED and DRAIN_GRANT count per slice. Exclusive-only use keeps
  every release 1.0 figure.
- The home never grants on a release, which closes the race between a
  release and a forward still in flight (the distributed queue lock of "Fast
  and scalable lock methods for video coding on many-core architecture",
  Section 3, grants there).
- Address-range locks: 4 domains per slice with 32 held and 32 waiting
  ranges each, groups of up to 8 items granted all or nothing, nesting
  inside a range the tile holds, oldest-first wake passes among compatible
  groups and the capacity block of the interface specification, and a wake
  pass wherever a tile reset removed a held or a waiting group.
- Far atomics on 16 KiB of SECDED-protected sync memory per slice: load,
  swap, add, and, or, xor, signed and unsigned min and max, and
  compare-and-swap on 32 and 64 bits, one per cycle per slice with a
  same-word bypass, single-bit correction with write-back, double-bit
  detection carried through the bypass, and ECC injection.
- Wait-on-address with 256 waiters per slice, kept in arrival order per
  word and half, woken one or all by the AMO that changes the word, and a
  wake-one that meets a reset tile handed on to the next waiter.
- Barriers: 64 per slice, any member count, sense reversal and one release
  per cycle, with the arrival tags in a tag RAM.
- The full command page with 16 windows per tile (ARG0 and ARG1 reset to
  zero by rst_ni and by a tile reset), the blocking WAIT read,
  interrupt status and enable, and every AXI4 burst type with narrow and
  partial-strobe beats.
- The clock-gate handshake with wake priority, cancellation on an early
  completion or on other AXI traffic, and interrupt delivery to a gated core.
- Tile reset: held locks are released (or poisoned, by policy), held range
  groups are released, a waiting tile leaves the middle of a queue, a range
  wait list or a waiter list without reordering it, its barrier arrivals are
  withdrawn, and every slice is purged before the port reopens.
- Lease timers on every held queue lock and range group, which log an
  expiry and raise the holder's lease interrupt without taking the lock.
- The APB4 register block with per-slice acquire, contention, range,
  AMO, wait and barrier counters, wait-time sum and maximum with a
  tear-free 64-bit read, a doorbell interrupt and the error log fed by every
  unit.
- A 5-port mesh router with three virtual channels, credit flow control and
  a 2-cycle hop, and network interfaces that add no cycle at zero load.
- An AMBA CHI subordinate (SN-F) port per slice for far atomics, reads and
  writes on the slice's sync memory from the coherent interconnect: every
  atomic at 4 and 8 bytes (AtomicCompare at 8 and 16) in both endians,
  ReadNoSnp, WriteNoSnpPtl, wake-one and wake-all address aliases, request
  order at each word, completion only after execution, direct data and
  write transfers, NDERR and DERR outcomes, and both resets.

Release 1.0 is tagged `v1.0` at commit d55a9ac. It holds every feature
above except shared and exclusive queue locks, on both builds, and every one
of the 16 units of `make pnr` meets every check in layout on its RTL.
Release 1.1 adds shared and exclusive queue locks on both builds. Its
simulation, proof and mutant results are below, both builds were
synthesized on its RTL, and every unit whose RTL it changed was laid out
again and meets every check (the layout table says which rows come from
which release), so all 16 units of `make pnr` meet on their RTL. Release
1.1 is tagged `v1.1` at commit 3fd272a.

Release 1.2 adds the AMBA CHI far-atomic completer port. Every slice of
both builds has one, through which agents on the chip's coherent
interconnect run far atomics, reads and writes on that slice's sync memory.
`cmg_top`, `cmg_small` and `cmg_large` carry its pins per slice
(chi_rst_ni through a synchronizer, chi_node_id_i, the four channels and the
link signals), and the flit structs are type parameters of `cmg_top`. The
link layer (`cmg_chi_link`) and the port (`cmg_chi_port`, with the link in
`cmg_chi_port_top`) take requests into a tracker of the configuration
struct's `chi_entries` (32 in both builds), and `cmg_slice_amo_arb` shares
the AMO unit's input between the mesh and the port round robin and counts
the CHI operations inside the unit for the port's drain wait after
chi_rst_ni. The AMO unit has a masked store, big-endian arithmetic and an
answer output to the port, and logs CHI ECC events as ChiEccCorrected and
ChiEccFatal. The port's refusals reach the error log as ChiRefused, and
`cmg_csr` counts CHI_OP and CHI_ERR per slice. The port is specified in the
interface specification, checked by a Murphi model with its partner and a
k-induction proof of the link, and tested on benches of its own and by 22
top-level tests with a CHI partner on every slice's pins, which all pass.
Both builds were synthesized with the port at full size, its netlist leaves
reset with every control output known, and the port (at 16 entries), the
changed AMO unit, the new `cmg_slice_amo_arb` and the slice's event and
error modules and the error log, whose records and events grew, meet every
check in layout. `cmg_csr`, which gained the CHI counters, has not been laid
out again. Release 1.2 is tagged `v1.2` at commit 669a8c0.

Since release 1.2, each slice's CHI port and its AMO path clear no state
between clock edges when one of their two resets is asserted alone. Each
slice synchronizes both resets on both edges, the port, the AMO unit and `cmg_slice_amo_arb` are cleared
synchronously from those levels and reset asynchronously only while both
domains are in reset, the port's control pins are gated by chi_rst_ni so
that they still fall at once, and the port's ready is a skid register in
the arbiter. Simulation checks fail whenever a signal crosses the boundary
between edges. Both builds were synthesized again, the three changed units
and cmg_csr were laid out and meet every check, and the gate-level reset
check passes (see below).

## Running

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` with the waivers of `rtl/lint.vlt`, and slang, on both builds |
| `make elab` | Yosys `read_slang` of both builds, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | the SymbiYosys proofs and cover runs of `dv/formal/proofs.lst` (router credit loop, buffer order, switch and arbiter bounds, queue-lock table, barrier release accounting, AMO serial order and the waiter's answers and wake order by k-induction, and bounded checks of the range home), each printed with its mode, depth and verdict |
| `make test` | every Verilator build of `dv/*/builds.lst` and every test of `dv/*/tests.lst`, with line coverage and the cover points of `dv/coverage/`, each build and run printed with its wall and CPU seconds (`make build` and `make run-tests` do the two halves) |
| `make coverage` | merges the coverage files that `make test` left and reports line, branch and cover-point figures for `rtl/` (`dv/coverage/report.py`) |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make model` | the Murphi models of the queue-lock protocol in both modes and of the CHI port with its partner, the reference rule's counterexample and the planted protocol, bypass and port faults (rumur, outside CI) |
| `make synth` | ASAP7 synthesis of a whole build (`SYNTH_TOP`, cmg_large unless set), the large units as parallel jobs (`SYNTH_JOBS`, 2 unless set), timed by OpenSTA at the slow corner (outside CI) |
| `make pnr` | the stock OpenROAD flow for ASAP7 from `syn/orfs/config.mk` and `syn/orfs/constraints.sdc`, one unit after another (`PNR_UNIT`, every unit unless set), and `syn/orfs/pnr_report.py` over the results (outside CI) |
| `make sta` | OpenSTA on the netlists of a `make synth` run (`SYNTH_TOP`), linked whole or around the nodes listed in `STA_NODES`: the worst setup path and the worst path that crosses units, with the port delays and between registers (outside CI) |
| `make gate` | the gate-level checks of a `make synth` run of cmg_small (`GATE_MODE`, netlists from `GATE_SYNTH`, results in `GATE_OUT`): each unit's netlist from X through reset in Icarus (`units`), `dv/gate/tb_gate.sv` on the whole netlist (`whole`), the same bench with one tile node and one slice node in gates (`node`), or the bench on the RTL in Verilator (`rtl`) (outside CI) |
| `syn/run_synth.sh <unit>` | ASAP7 synthesis and floorplan-stage timing of one unit, at `SYNTH_PRESET` if set (outside CI) |

The test command is `make build lint elab`, then `make run-tests formal`,
then `make coverage mutants`, which is what `.ci/run` calls after installing
any missing tool (ccache among them). The builds run first and alone, with
two long builds at a time beside the unit testbenches. The tests then run
with lint, elab and the proofs beside them, and coverage runs beside the
planted faults. Every timed run has a core of its own, and a compiler cache
in a temporary folder serves the mutant copies. The run ends with the CPU
time of each step, the wall time, the core count and the total CPU time. CPU
time depends on the machine and above all on free memory, because the kernel
charges page reclaim during the top-level compiles to them as system time.
The aim is at most 6,000 s of CPU, so that a 2-core machine at half the speed
ends inside CI's 120-minute limit. The CI row of the results gives the
figures.

The top-level tests run on three builds. top_large takes the tests that
need 64 tiles, 8 slices or 14 hops: the two 64-tile fairness tests, the
large-build latency figures (the four top_rw_*_latency_large tests,
top_rw_active_crossing and top_chi_latency_large), the full waiter tables
(top_wait_full, top_wait_full_words), the 64-arrival barriers
(top_barrier_all_large, top_barrier_next_during_release_large) and the CHI
tests of all eight ports (top_chi_opcodes_large, top_chi_random_large).
top_reduced, built with the queue-lock tests alone, takes
top_random_locks_reduced and top_rw_random_reduced. top_small takes every
other test, top_amo_random_large, top_mixed_large and top_rw_random_large
among them, whose checks do not depend on the tile count. top_large is
built without coverage, because the other builds reach every line, branch
and cover point that its tests reach, and `make coverage` says that it
reads no file from it. Each group of top-level tests runs in a process of
its own in `dv/top/tb_top.sv`, so that no C++ function of the bench holds
every test.

## Measured results

Each figure names the test or target that printed it, run by `make test`
unless a row says otherwise. Targets are the customer's, and the other
limits are the interface specification's.

| quantity | target or limit | measured | measured by |
|---|---|---|---|
| uncontended acquire, LOCK_ACQ W beat to RVALID of the WAIT read | at most 4h + 12 cycles | exactly 4h + 12 at h = 0 to 4 (12 to 28 cycles). No tile of the small build is 5 or 6 hops from a home | top_acquire_latency |
| handoff, LOCK_REL W beat to wake of the gated waiter | at most 2h + 10 cycles, never through the home | 2h + 6 at h = 1 to 6, and the home's ACQ counters do not move during a handoff | top_handoff_latency |
| all 16 tiles on one lock, 20-cycle hold | every waiter within 15 handoffs, worst wait printed | worst 15 handoffs, worst wait 598 cycles | top_fairness_small |
| all 64 tiles on one lock, 20-cycle hold | every waiter within 63 handoffs, worst wait printed | worst 63 handoffs, worst wait 2,670 cycles | top_fairness_large |
| shared and exclusive: uncontended acquire in either mode, and a reader joining the group that holds the lock | at most 4h + 12 cycles | exactly 4h + 12 in every row: small, every tile to a lock on each slice in both modes and 15 joins each to a group granted by the home and by a writer; large, one tile for each h = 0 to 12 in both modes and 13 joins of each kind | top_rw_acquire_latency, top_rw_acquire_latency_large |
| writer to writer, and writer to the first reader of the next group | at most 2h + 10 cycles, never through the home | 2h + 6 on the pairs of top_handoff_latency, with (0, 63) and (63, 0) at 14 hops on the large build | top_rw_handoff_latency, top_rw_handoff_latency_large |
| a reader's grant to the wake of the next reader of its group, h' hops apart | at most 2h' + 10 cycles | 2h' + 4 on every pair: h' = 1, 2 and 6 on the small build, and 1, 2, 4, 8 and 14 on the large build | top_rw_handoff_latency, top_rw_handoff_latency_large |
| last reader's LOCK_REL to the drain writer's wake | at most 2(h1 + h2) + 12 cycles | exactly 2(h1 + h2) + 12 for groups of one and three readers on three reader and writer pairs per build (up to 50 cycles at h1 = 12, h2 = 7) | top_rw_drain_latency, top_rw_drain_latency_large |
| leader's LOCK_REL to the drain writer's wake when the writer's ACQ crosses the leader's ACTIVE(open) | at most 6hL + 2h2 + 22 cycles | exactly the limit: 48 and 52 cycles (small, hL = 4), 96 and 108 cycles (large, hL = 12) | top_rw_crossing_latency, top_rw_crossing_latency_large |
| the writer's ACQ stepped across the leader's ACTIVE(open), large build, leader 12 hops and writer 1 hop from the home | 96 cycles while the ACQ arrives first, otherwise the drain and acquire bounds | 61 offsets: 54 at or under 96 (worst 96), 7 later ones exactly at the later of the drain and acquire bounds | top_rw_active_crossing |
| shared and exclusive fairness, half of the tiles readers, 20-cycle hold | every request granted after at most tiles - 1 groups, worst wait printed | small: worst 13 groups (limit 15), 597 cycles. Large: worst 44 groups (limit 63), 2,350 cycles | top_rw_fairness_small, top_rw_fairness_large |
| AMO throughput, 8 tiles driving one slice | 1 per cycle per slice on distinct words, 1 per 2 cycles on one word | 1.000 per cycle on distinct words and 0.500 per cycle on one word, counted at the slice | top_amo_throughput |
| AMO unit alone, answer port ready | 1 per cycle on distinct words | 400 in 400 cycles on distinct words, 400 in 798 on one word, at both presets | amo_throughput, amo_reduced_throughput |
| C-Lock Section 3.5 scenario, T0 to T9 | gate order 3, 0, 2 and grant order 0, 2, 3, as the interface specification's table | gated in order 3, 0, 2 and granted in order 0, 2, 3 | top_range_c_lock |
| range release or purge to grant at the range home, k items granted, n visited first | the interface specification's bound, 11 + n + k after RANGE_END and 8 + n + k after PURGE | 11 + k for k = 1 to 8 after RANGE_END, 8 + n + k after PURGE | range_wake_latency, range_purge_wake, range_purge_wake_2 |
| barrier release | one release per cycle to every arrived tile, 3 cycles for m = 1 | 16 releases in 16 cycles and 64 in 64, and m = 1 answered in 3 cycles | barrier_all, barrier_all_large, barrier_single |
| waiter answers | one per cycle | 64 wake-all answers in 64 cycles | waiter_rate |
| wait-on-address at its limit | every answer in a serial order of the word | 256 waits pending on 4 words of one slice and 64 answered FULL, with 581 operations checked in 586 search states | top_wait_full_words |
| NACK and retry at the top level | every NACK predicted by the model's sets | 2,154 NACKs retried among 3,101 grants, none outside a set the model could hold full | top_random_locks_reduced (16 sets of 2 ways) |
| lease expiry after the first HOLDING cycle, limit L | between L and L + L/16 + 24 cycles | 416 cycles at L = 400 (queue lock), 311 and 319 at L = 300 (range groups) | top_lease_qlock, top_lease_range |
| network zero-load latency, injection to ejection | 2(h + 1) cycles | exactly 2(h + 1) for every pair, h = 0 to 6 on 4x4 and 0 to 14 on 8x8 | noc_small_latency, noc_large_latency |
| one class alone on a link | 1 flit per cycle | 200 flits in 200 cycles over 6 hops, each class | noc_small_stream |
| worst arbitration wait, grants of one output | local 14, north and south 13, east and west 11 | local 14, north 4, east 3, south 4, west 5 (4x4, saturated) | noc_small_arbitration_1 |
| queue-lock home, request to answer | 4 cycles | GRANT, FWD, REL_DONE and NACK in 4 cycles | qlock_latency |
| same-set operations back to back | 1 per cycle | 800 operations in 800 cycles | qlock_same_set |
| queue-lock home, shared and exclusive rules | 4 cycles | every rule answered in 4 cycles, and the second message of rule 2 (the link-only FWD) and of a closing rule 4 (the FWD after the COUNT) in 5, because the NI takes one flit per cycle | qlock_rw_rules |
| Murphi message model, shared and exclusive modes (3 tiles, 2 locks, 3 acquires, and 4 tiles on 1 lock) | no violation | 385,051 and 243,405 states, no violation. Exclusive-only at the release 1.0 bounds: 558,173 states. The reference design's release rule fails in 7 steps, and each of 4 planted protocol faults fails | make model |
| Murphi model of the CHI port and its partner (2 or 3 requests, a tile operation, link deactivation, rst_ni and chi_rst_ni) | no violation | 2,920,303, 4,661,004 and 3,970,877 states in three configurations, no violation, and each of 6 planted faults fails within 19 steps | make model |
| Murphi home pipeline model, both modes | no violation | 945,655 states, no violation, and each of 13 planted bypass and decision faults fails within 10 cycles | make model |
| formal proofs | ordering, exclusive ownership, nothing lost or duplicated, a bounded proof with its depth | 17 runs pass, 9 proofs by k-induction (router credit loop, buffer order, arbiter, switch, barrier releases, AMO serial order, the waiter's answers and wake order with a 4-entry table, and the CHI link layer's credits and flits), the queue-lock home in both modes bounded at 11 steps, the range home's three properties bounded at 16, 14 and 15 cycles, and 4 cover runs. They took 431 s of CPU in all in the CI run below, the longest 133 s | make formal |
| RTL line and branch coverage | 90% and 90% | 99.2% of lines (3,901 of 3,931 line points) and 98.9% of branches (1,470 of 1,487) over the suite with no exclusion, and every cover point hit. top_large is built without coverage, and top_mixed_rst, a listed known issue, leaves no coverage file | make coverage |
| CHI, RXREQ flit to DBIDResp or ReadReceipt, zero load | at most 3 cycles | 3 cycles for every atomic, WriteNoSnpPtl and ordered ReadNoSnp on every slice of both builds | top_chi_latency, top_chi_latency_large |
| CHI, data flit (or ReadNoSnp request) to CompData or Comp, zero load | at most 12 cycles | 8 cycles for every atomic, WriteNoSnpPtl and ReadNoSnp, 4 for CleanShared, on every slice of both builds | top_chi_latency, top_chi_latency_large |
| CHI throughput at one port, partner turnaround 4 cycles, credit-count assertion on | 1 per cycle per slice on distinct words for requests that return data, 1 per 2 cycles for writes and AtomicStore, 1 per 2 cycles on one word | 199 in 199 cycles (1.000), 99 in 189 (0.524) and 99 in 198 (0.500), with both slices' ports driven | top_chi_throughput |
| CHI and tile AMOs driving one slice together | each source at least half of each rate | tile AMOs and CHI 0.499 and 0.499 per cycle with CHI requests that return data, 0.499 and 0.499 with CHI writes, 0.250 and 0.249 on one word, over a 503-cycle window on slice 0 | top_chi_throughput |
| tile AMOs with the CHI port idle | the AMO row above | 1.000 per cycle on distinct words and 0.501 on one word | top_chi_throughput |
| planted faults | 30 drawn across the units, then rows drawn from the lines each feature changed, survivors proved or at most two waived | 47 rows: 43 killed, 3 proved equivalent (M18 and M12 by eqy, M07 by a SymbiYosys miter from reset) and 1 waived (M29). Rows M31 to M39 were drawn from the lines changed for shared and exclusive locks, M40 to M42 from the CHI link layer, M43 to M46 from the CHI port, M47 and M48 from the AMO unit's CHI log codes and the port's error backlog, and M49 and M50 from the slice's AMO input arbiter and CHI operation count (cmg_slice_amo_arb), all killed. M14 to M16 left the table with their lines. Since the synchronous clears, M45 names the clear branch of the tracker's credit flop, because the asynchronous reset value beside it is overwritten by the clear before any check, and M50's line reads the arbiter's pending CHI source (the port's request or the skid register) with the same fault. 1,665 s of CPU in the CI run below (M49 and M50 each rebuild a copy of top_small, 916 s and 121 s) | make mutants, dv/csr/m18_eqy.sh, dv/formal/mutants/m07_equiv.sh, dv/formal/mutants/m12_eqy.sh |
| CI run, `.ci/run` on a clean clone with an empty HOME | at most 6,000 s (100 minutes) of CPU, so that a 2-core machine at half the speed ends inside the 120-minute limit | not met. Best figure 6,342 s of CPU (2,397 s wall, 8 cores) on an earlier tree. The run on this tree passed every step, 429 tests passed, 0 failed and 1 known issue, 17 proofs, coverage, and 43 mutants killed with the others proved or waived, in 2,663 s wall and 7,975 s of CPU on 8 cores (builds 3,978 s, mutants 1,665 s, tests 997 s, formal 646 s, elab 380 s, lint 305 s). The mutant step doubled because the rows on the arbiter and the port rebuild their copies. CPU time varies by machine by up to two times: an earlier suite took 6,498 s on one machine and 14,204 s on another of the same kind | .ci/run |

Shared and exclusive queue locks changed cmg_qlock_home (a 96-bit way, so 12
macros instead of 8, and a decide stage of its own), the tile agent's NEXT
registers and window, cmg_csr, the slice's dispatch and event register, and
the package's forward payload (16 to 24 bits), which every NI, router and
slice merge carries. Each table below says which RTL its rows come from.

Synthesis at the slow corner, 2,350 ps clock, from `syn/run_synth.sh <unit>`
(ASAP7, Yosys without ABC optimization, small modules flattened into their
parents, ideal clock, before placement), each unit with its small-build
parameters unless the preset is named. The rows of cmg_tile_agent,
cmg_qlock_home, cmg_csr, cmg_agent_next, cmg_slice_dispatch and
cmg_slice_events were run on the RTL of release 1.1 and give the cell count
after the floorplan step. The other rows are release 1.0's, and every figure
of those except cmg_noc_router's was measured before the SDC's clock period
was given the name that the flow's mapping reads, so ABC mapped those
netlists without a clock target. The slacks are OpenSTA's on those netlists.

| unit | preset | cells | worst setup slack | note |
|---|---|---|---|---|
| cmg_range_home | small | 257,715 | +366.9 ps | reg2reg +662.0 ps |
| cmg_range_home | reduced | 37,840 | +438.4 ps | 2 domain banks, split by stage. The split keeps the stage modules apart in synthesis, and before it the unit was 33,935 cells at +339.4 ps |
| cmg_tile_agent | small | 58,099 | +183.1 ps | from tile_clear_i into the NEXT registers, reg2reg +725.4 ps |
| cmg_agent_core | small | 46,531 | not timed | synthesis only, the floorplan step was stopped. cmg_agent_window alone is 27,103 |
| cmg_noc_router | small | 41,318 | +1,018 ps | release 1.0, before the forward payload grew |
| cmg_waiter | small | 122,402 | not timed | synthesis only, the floorplan step was stopped |
| cmg_waiter | reduced | 26,435 | +900.1 ps | from wait_op_valid_i to the room flag, reg2reg +1,424.4 ps |
| cmg_amo_unit | small | 14,965 and 18 macros | +424.6 ps | in2out from wait_room_i to req_ready_o, and hold -5.2 ps on the same path, left to hold repair |
| cmg_amo_unit | reduced | 25,067 and 2 macros | +401.4 ps | check rows in flops, reg2reg +1,217.5 ps |
| cmg_barrier | small | 20,416 and 2 macros | +648.4 ps | from the decide stage through the tag-row hold to req_ready_o, 68,094 cells before the tag RAM |
| cmg_barrier | large | 44,752 and 8 macros | +537.4 ps | the same path |
| cmg_qlock_home | small | 17,081 and 12 macros | +174.8 ps | in2out from req_i to req_ready_o, reg2reg +781.3 ps from the decide stage's bypass select into the response queue |
| cmg_qlock_home | reduced | 32,545 | +283.1 ps | table in flops, in2out from req_i to req_ready_o, reg2reg +981.4 ps |
| cmg_csr | small | 10,819 | +221.2 ps | in2out from the APB request to log_pop_o, reg2reg +1,410.6 ps |
| cmg_recovery_log | small | 9,699 | +988 ps | |
| cmg_agent_next | small | 10,748 | +109.2 ps | in2out from rel_index_i to launch_req_o, reg2reg +1,537.9 ps |
| cmg_slice_dispatch | small | 10,524 | +173.4 ps | in2out from the request type to req_ready_o, reg2reg +1,818.6 ps |
| cmg_slice_events | small | 428 | +1,320.9 ps | from the event register to event_o |

`make synth SYNTH_TOP=cmg_tile_agent` keeps every submodule as its own
module and times the whole netlist. On release 1.0 it gave 50,433 cells and
+294.7 ps, with the worst path from tile_clear_i into the NEXT registers.

`make synth` runs with `SYNTH_ARGS=-noabc` and the flow's one-pass ABC area
script, with 2 jobs (`SYNTH_JOBS`). Both builds were synthesized on this
tree's RTL, with the CHI port of every slice at its full 32 tracker entries,
and every job has positive setup slack at the slow corner. Areas are Yosys's
chip area of each job, RAM macros included.

| module | cmg_small cells | area (um2) | slack | cmg_large cells | area (um2) | slack |
|---|---|---|---|---|---|---|
| top glue | 65,390 | 8,374.3 | +1,233.8 ps | 260,173 | 33,231.2 | +1,244.0 ps |
| cmg_tile_agent | 16 x 49,990 | 6,502.5 | +208.1 ps | 64 x 50,610 | 6,563.8 | +244.9 ps |
| cmg_noc_router | 16 x 42,480 | 6,087.9 | +962.5 ps | 64 x 42,480 | 6,087.9 | +962.5 ps |
| cmg_range_home | 2 x 290,004 | 36,961.9 | +388.4 ps | 8 x 290,001 | 36,961.8 | +388.4 ps |
| cmg_waiter | 2 x 142,210 | 19,167.6 | +994.0 ps | 8 x 143,184 | 19,266.8 | +977.9 ps |
| cmg_barrier | 2 x 21,240 | 3,220.1 | +685.0 ps | 8 x 49,283 | 8,405.1 | +541.9 ps |
| cmg_amo_unit | 2 x 17,499 | 7,120.0 | +438.2 ps | 8 x 17,342 | 7,114.5 | +442.9 ps |
| cmg_qlock_home | 2 x 18,100 | 5,733.3 | +146.0 ps | 8 x 18,134 | 5,734.2 | +150.8 ps |
| cmg_chi_port_top | 2 x 72,378 | 10,126.9 | +52.9 ps | 8 x 72,378 | 10,126.9 | +52.9 ps |
| cmg_recovery_log | 10,329 | 1,499.0 | +953.8 ps | 25,767 | 3,818.0 | +744.0 ps |
| cmg_csr | 12,694 | 1,654.2 | +389.4 ps | 46,296 | 6,012.0 | +391.1 ps |
| whole build | 2,690,749 | 377,633.1 | +52.9 ps | 11,012,394 | 1,553,643.8 | +52.9 ps |
| wall time | about 11 min | | | about 13 min | | |

The worst path of both builds is in the CHI port, the same in both, from
chi_run_i to the slot flops of the response side's data queue (31 levels, 1,338.2 ps after the 940 ps input budget, which treats
chi_run_i as an input from another unit although its synchronizer sits
beside the port in `cmg_top`). The next is in2out in cmg_qlock_home, from
req_i to req_ready_o. Both runs shared an 8-core machine with a layout, and
every other unit gives the figures of release 1.2.

Layouts by `make pnr`, read by `syn/orfs/pnr_report.py` (slack in ps). A
unit passes with every net routed, no router DRC violation, no negative slack
at either corner, and every RAM macro placed with its input pins on nets and
no logic cell in its 2 um halo.

| unit | how | cells | area (um2) | setup WC | hold WC | setup BC | hold BC | DRC | unrouted | result |
|---|---|---|---|---|---|---|---|---|---|---|
| cmg_noc_ni | whole | 1,418 | 115.6 | +75.7 | +24.5 | +271.2 | +5.7 | 0 | 0 | met |
| cmg_noc_ni with a slice | whole, HasSlice=1 | 5,510 | 695.6 | +16.9 | +6.8 | +245.2 | +11.4 | 0 | 0 | met |
| cmg_csr | whole | 12,347 | 1,613.5 | +225.9 | +1.0 | +353.3 | +6.9 | 0 | 0 | met |
| cmg_recovery_log | whole | 10,443 | 1,558.4 | +539.1 | +35.0 | +1,005.3 | +23.9 | 0 | 0 | met |
| cmg_qlock_home | whole, 12 macros | 16,545 | 5,636.6 | +89.7 | +5.7 | +310.6 | +6.0 | 0 | 0 | met |
| cmg_slice_dispatch | whole | 10,775 | 1,605.1 | +126.7 | +26.1 | +314.5 | +16.8 | 0 | 0 | met |
| cmg_slice_events | whole, 30% utilization | 1,108 | 113.4 | +1,238.9 | +12.5 | +1,328.0 | +20.6 | 0 | 0 | met |
| cmg_slice_errors | whole | 1,805 | 257.1 | +253.8 | +22.1 | +370.2 | +18.9 | 0 | 0 | met |
| cmg_slice_local | whole | 357 | 41.4 | +313.5 | +16.4 | +399.8 | +18.9 | 0 | 0 | met |
| cmg_slice_merge | whole | 35 | 3.7 | +275.5 | +6.8 | +379.9 | +11.2 | 0 | 0 | met |
| cmg_slice_amo_arb | whole, 20% utilization | 1,945 | 220.5 | +122.8 | +1.9 | +287.5 | +8.0 | 0 | 0 | met |
| cmg_noc_router | whole | 41,711 | 6,173.9 | +504.8 | +25.4 | +1,027.4 | +17.0 | 0 | 0 | met |
| cmg_barrier | whole, 2 macros | 19,584 | 2,997.2 | +170.8 | +10.5 | +827.6 | +6.9 | 0 | 0 | met |
| cmg_tile_agent | whole | 52,927 | 6,785.4 | +10.9 | +13.4 | +302.8 | +16.3 | 0 | 0 | met |
| cmg_amo_unit | whole, 18 macros | 15,924 | 7,046.0 | +341.4 | +7.2 | +409.0 | +9.8 | 0 | 0 | met |
| cmg_waiter | whole, CmgCfgReduced | 25,053 | 3,488.9 | +812.9 | +16.8 | +1,139.0 | +14.5 | 0 | 0 | met |
| cmg_range_home | whole, CmgCfgReduced | 36,161 | 5,000.3 | +353.4 | +20.1 | +928.6 | +14.6 | 0 | 0 | met |
| cmg_chi_port_top | whole, CmgCfgReduced (16 tracker entries) | 43,001 | 5,850.6 | +66.9 | +9.8 | +356.7 | +12.0 | 0 | 0 | met |

`make pnr` lists every unit and how it goes. Most go whole at the small
preset, the barrier, the router and the tile agent among them. The tile agent
goes whole, about 50,000 cells, with its AXI front end, clock-gate control,
windows, NEXT registers, message unit and recovery and the wires between
them, because the launch path from the register write to the launch request
passes straight through its window unit, which a layout of that unit alone
gives only 20% of the period. The
waiter (122,402 cells at the small preset), the range home (37,840 cells
with the reduced preset's 2 domain banks) and the CHI port (78,722 cells
with 32 tracker entries) go at `CmgCfgReduced`. The slice's
dispatch queues and event register are modules of their own, so cmg_slice
holds only instances.

The rows of cmg_qlock_home, cmg_tile_agent, cmg_noc_router, both cmg_noc_ni
rows, cmg_slice_dispatch, cmg_slice_local and cmg_slice_merge come
from runs on release 1.1's RTL, one after the other with 8 threads
(`NUM_CORES=8`). cmg_slice_local and cmg_slice_merge gave the same figures
as in release 1.0. The router, whose forward buffers grew with the 24-bit payload, took 37
minutes (its detailed route 19 minutes at 15.8 GB). The home took 18 minutes
(its detailed route 11 minutes at 9.5 GB), and the tile agent 72 minutes
(its detailed route 40 minutes at 18.3 GB). The worst setup path of the home
runs from the decide stage's bypass select into the response queue, and that
of the tile agent from tile_clear_i through the launch into the NEXT
registers, as in synthesis.

The cmg_chi_port_top row (link and port together) comes from `make pnr
PNR_UNIT=cmg_chi_port_top` with 8 threads on the RTL in which the port is
cleared synchronously by chi_run (commit 42f0abe, whose synthesized RTL is
this tree's), at `CmgCfgReduced`, whose `chi_entries` of 16 halve the
tracker. It took 44 minutes, its detailed route 25 minutes at 15.2 GB, and
its worst setup path runs from chi_ans_i into the response side's data queue
(+66.9 ps at the slow corner). The port at its full 32 entries (78,722
cells) was laid out once, before the error record was registered inside the
port, and missed by one input-to-output path (-101.6 ps, chi_ans_i through
the tracker to the error record output), with a detailed route of 24.3 GB
that needed swap, past the machine's 24 GB. `make synth` times the port at
its full size (the synthesis table above).

The rows of cmg_slice_events, cmg_slice_errors and cmg_recovery_log come
from `make pnr PNR_UNIT="cmg_slice_events cmg_slice_errors cmg_recovery_log"`
on release 1.2's RTL, whose package gives the event register the two CHI
bits and the error records the three CHI codes. The cmg_csr row, with the
CHI_OP and CHI_ERR counters, comes from `make pnr PNR_UNIT=cmg_csr` with 6
threads on release 1.2's RTL, which this tree does not change for cmg_csr.
It took 10 minutes, its detailed route 6 minutes at 5.4 GB, and its worst
setup path runs in2out from rst_ni to the APB response.

The cmg_amo_unit and cmg_slice_amo_arb rows come from `make
pnr PNR_UNIT="cmg_amo_unit cmg_slice_amo_arb"` with 8 threads on this tree's
RTL, in which both are cleared synchronously by run and the arbiter holds
the port's skid register. The AMO unit took 16 minutes, its detailed route
10 minutes at 9.9 GB, and its worst setup path runs from wait_room_i to
req_ready_o, as in every earlier layout. The arbiter is laid out at 20%
utilization because its 553 pins do not fit the perimeter of a die at the
default 40%. It took 2 minutes, and its worst setup path runs in2out from
chi_valid_i through the pick to the AMO unit's request (unit_o), which has
the whole period less both port budgets.

The rows of cmg_range_home, cmg_waiter and cmg_barrier come from release
1.0's runs. Their source files did not
change for release 1.1, and the package change that reaches them is the two
new event bits, which they drive to zero. The range home's detailed route
took 93 minutes at 12.0 GB with the default 3 threads. The units laid out
before release 1.0's tile agent were run on earlier RTL. Since the landing
at 875df51, whose README gave those rows, their RTL changed only in the
names of widths and fields and in the place of assertions, and Yosys proved
each of them equivalent between that RTL and release 1.0's (read_slang, proc,
flatten, then equiv_make, equiv_simple and equiv_induct, with the macro as a
black box).

Of the small build's cells, 492 (211 of them flops, 95.8 um2) are in no
layout row, and all are in cmg_top: the subsystem reset synchronizer, a
two-flop tile-reset synchronizer, a doorbell flop and an error-interrupt flop
per tile with the decode of the target tile, the tile-clear inverter per tile,
and the configuration register per mesh row. Each belongs to one tile or one
row, so a floorplan of the chip places it next to that tile or row. They were
counted in a synthesis of cmg_small with every unit of `make pnr` as a black
box.

`make sta` links the netlists of a `make synth` run and times the paths that
cross a unit's ports whole, which no job of `make synth` does. `make sta
SYNTH_TOP=cmg_small` timed the whole small build on the netlists of release
1.1's `make synth` run, in 15 min 58 s and 7,686 MB on the shared machine,
and no path fails. On this tree's netlists it stopped at its memory limit
of 8,000,000 KB (`STA_MEMORY_KB`) after 3 min 29 s, with 7,781 MB in use,
so the crossing figures below are release 1.1's and the paths across the
CHI port's new boundary (the skid register's ready, the synchronized reset
levels) have not been timed whole. The reset synchronizer's output gate drives all 92,917
reset pins with no buffers before layout, so its arcs are cut, as the unit
jobs treat that reset as an ideal port. Every path out of cmg_barrier,
including the tag of a barrier answer through the slice's merge, has at
least +868.6 ps. `STA_NODES="4 5"` times around one tile node and one slice
node only. On netlists of the RTL before the window result registers were
given a reset it gave the same figures in 2 min 31 s and 2,343 MB, and it
was not rerun on this release.

| pass | worst crossing slack | path |
|---|---|---|
| with the SDC's port delays at the top's ports | +299.1 ps | `wait_ack_i` through a cmg_tile_agent to its AXI response port, also the worst path of the build |
| between registers | +583.9 ps | from the read pointer of the queue-lock home's answer queue through the slice merge, the NI's class arbiter and the merge's ready into the barrier's episode queue |

The gate-level run `make gate GATE_MODE=node` runs `dv/gate/tb_gate.sv`
(acquire, handoff, AMOs, a two-member barrier, a two-item range group that
a second tile waits behind, and a wait woken by a wake-one AMO, from tiles 13
and 9, all homed on slice 0 at node 5) in Icarus 13, zero-delay without SDF,
with ASAP7 netlists of `make synth` for the tile node `u_top.gen_node[9]`
(its tile agent and router) and the slice node `u_top.gen_node[5]` (its
router and the five home units of its slice), and the top's own netlist,
which holds all 16 NIs and the glue of both slices, in gates too. The other
36 unit instances (15 tile agents, 14 routers, the home units of the slice
at node 10, cmg_csr and cmg_recovery_log) run as the RTL elaborated by Yosys
(read_slang, proc, flatten, no technology mapping), not as gates. The bench
counts the messages at tile 9's agent ports, at the slice's request, forward
and response ports and at node 9's router, so each phase is known to pass
through the gate-level tile and slice, and the range and wait phases through
the gate-level range home, AMO unit and waiter. On the netlists of the
`make synth SYNTH_TOP=cmg_small` run of release 1.1 above (681,285 ASAP7
cells in gates) it passed after 770 cycles, with every control output known
after reset, in 6 min 38 s wall beside a layout (compile 2 min 19 s at
8.6 GB, run 3 min 58 s at 3.1 GB). Running the bench
on a netlist first showed that it drove tile 15 - t where it meant tile t,
because a netlist flattens each unpacked port array with element 0 in the
highest bits, and the bench now follows that order.
`make gate GATE_MODE=units` takes each unit's netlist from X through reset,
and on the netlists of this tree's `make synth SYNTH_TOP=cmg_small` run every
control output of all ten units, the CHI port's included, is known
afterwards (1 min 44 s). The port's netlist goes through rst_ni with
chi_rst_ni and chi_run_i, the AMO unit's with run_i, and then a partner brings both links up and must receive a
credit on RXREQ and RXDAT. Its control outputs are every LCRDV, FLITPEND and
FLITV, the link and SACTIVE outputs, the AMO request valid, the error
record's valid and the error strobe. The flit payloads, the AMO request and
the error record are data, which the interface specification leaves
unreset. The check sends no request, so a flop that matters only with an
entry in use is not reached, and it does not take either reset alone.

## Known issues

Failing tests, unhit cover points and surviving mutants are listed in
`dv/known_issues.lst`, where they still run and are reported without
failing CI.

| item | kind | reason |
|---|---|---|
| gate-level test of the whole netlist | not run, one tile node and one slice node instead | Icarus stopped at its 8 GB limit after 1 min 41 s compiling the 2.47 million-cell netlist of cmg_small, and about 27 GB would be needed. The gate-level run through one tile node and one slice node is described below the layout table |
| range home proofs | bounded | range_overlap, range_group and range_order are bounded at 16, 14 and 15 cycles, which reach a two-item grant and a refused overlap but neither a wake pass nor the capacity block. The range bench checks these with the same properties as concurrent SVA and with its own model, and the top-level tests with the reference model |
| waiter proofs | smaller table | waiter_answer and waiter_wake_order close by k-induction on a 4-entry table. At 8 and 32 entries they did not finish in seven minutes. The concurrent SVA of the same properties runs at full size in the waiter bench. Every recorded WAIT answered at least once (a liveness property) is not proved |
| M29 | waived mutant | the extra loop pass reads an out-of-range bank entry, which Verilator returns as the in-range one, so no simulation can kill it, and eqy cannot prove it through the X. The reason is in `dv/mutants/waivers.tsv` |
| mutant split | rule not met | 14 of the 30 rows are in control logic and 16 in data paths, one short of half, because the draws of dv/mutants/draws.sh asked for 14 control lines in all. Draws only add rows and the table holds 30, so the split stays |
| top-level test builds | CI time | Verilator 5.052 writes every scheduled function once per instance, so the C++ of top_small is 210 MB (the bench 98 MB, the tile agents 50 MB, the slices 32 MB) and that of top_large 500 MB (the tile agents 181 MB, the bench 133 MB). Its hierarchical mode stops with an internal error on the type parameters. The top-level builds of top_small and top_large compile each C++ file on its own in 4 jobs, the design's files at -O1 and the files that hold testbench coroutines at -O0, because gcc takes over half an hour for those at -O1. This doubled the CPU of those builds and cut their tests' CPU to about a fifth. Each group of tests is a process of its own, so the largest bench coroutine (the range tests) compiles in about 46 s of CPU, where the single process that held every test took about 260 s and most of the build's wall time. top_reduced stays at -O0 in four groups and is built with the queue-lock tests alone |
| model_read_racing_relaunch | model weakness | when a window is launched again before the B of its earlier launch, the reference model keeps only the state before the last launch, so it can reject a value from an earlier state or take an ambiguous value as the last launch's outcome. No test presents such writes. Found by reading the model |
| model_read_racing_writes | model weakness | with two writes to one window open at once, the reference model ends the race of an ARG0, ARG1 or STATUS read at the first B, so a read between the two B responses that shows the older value fails. No test presents such writes. Found by reading the model |
| interrupt status bit 1 | behaviour to note | the error bit is set in every cycle the error log is non-empty, so writing 1 clears it only once the log is empty |
| qlock_home proof | bounded | the proof of both modes does not close by k-induction, so make formal checks it to 11 steps from reset (bitwuzla). The counterexamples to induction that remain are about queue order, a writer placed against closures whose ACTIVE(k, W) the home has not yet taken, and closing them needs ranks for groups and closing writers in the harness. Two of the eight cover points (an ACTIVE(open) with group size 0, and two closures pending at once) are first reached at steps 13 and 15, beyond the proof's depth, and their cover run (`dv/formal/qlock/qlock_cover_deep.sby`, 652 s) is not in make formal. The other six are in make formal as qlock_home_cover |
| CHI_ERR across chi_rst_ni | behaviour to note | when a Comp and a CompData both complete with an error in one cycle, the second error strobe leaves one cycle later from a backlog count, and the port's clearing after chi_rst_ni in that cycle empties the backlog, so CHI_ERR counts one request fewer. The interface specification allows it. Found by reading the RTL |
| make sta on this tree | not run to the end | the whole-build crossing timing of cmg_small stopped at its 8 GB memory limit on this tree's netlists, and the figures given are release 1.1's. Every unit job of make synth and every unit layout has positive slack with the SDC's port budgets |
| short reset pulses | behaviour to note | rst_ni and chi_rst_ni must stay low across three rising edges, as the interface specification requires. A shorter pulse reaches the asynchronously reset logic but can be missed by the two-stage synchronizers that clear the CHI port, the AMO unit and its arbiter. No test drives such a pulse |
| csr mutant row | not drawn | the lines of cmg_csr changed for the two counters are case items and strobe assignments that no operator of the draw list alters, so the planned csr row has no line |
| random streams of the split bench | behaviour to note | since each group of top-level tests runs in a process of its own, 17 random tests draw a different stream from the same seed than before (among them top_random_locks, top_fairness_small, top_range_c_lock, the rw random and fairness tests and top_murphi_chi_no_drain_wait). Their checks and seeds are unchanged and they pass, and the cause of the changed order of draws has not been found. The changed stream hid the reader-writer random threads' tile-reset race for seed 504 before the threads were fixed |
| M50 | killed by an assertion | the slice's fault that always gives the AMO unit to the CHI port is killed in make mutants by the arbiter's own assertion in top_chi_chi_rst. top_chi_throughput also fails on it by its rate check (tile AMOs at 0.000 per cycle), which was seen once outside make mutants |

Weaknesses found by reading or by the benches, not yet covered:

- A NACK cannot be seen at the ports, so the top-level check reads the
  response input of each tile agent inside the design, and it accepts any
  NACK while the set could be full in some legal order, which on small
  crowded sets accepts almost every NACK.
- The range-grant bound at the ports is checked from the R beat of a held
  WAIT read, with 12 cycles of slack, and after a PURGE from the reset
  tile's port reopening, which is later than the injection the
  specification counts from.
- `make sta` times the paths that cross units before placement and with an
  ideal clock. Its worst crossing path, +583.9 ps between registers, is a
  valid-to-ready path through four modules that could lose margin in a
  layout.
- Synthesis merges the four identical per-row copies of the configuration
  register in cmg_top into one, which undoes the per-row registering.
- The gate-level run is zero-delay without SDF and short. Its range group
  and its wait each run once, and the handoff GRANT crosses the gate-level
  router and tile, not the slice.
- The network latency sweep derives its rounds and its disjointness check
  from one XY path function of the bench, so a wrong path would be caught
  only by the exact latency check or the path length check.
- The time-outs of the test, proof and mutant runs are wall-clock ones, so
  other work on the machine can make a run time out.
- Both layout corners read the single-corner liberty of the register-file
  macro.
- The reference model accepts any IRQ_STATUS value read within 16 cycles of
  a doorbell, an IRQ_ENABLE write or a clear, and never compares irq_o with
  IRQ_STATUS and IRQ_ENABLE. A doorbell lost where it meets a clear is
  checked only by top_probe_doorbell_clear, for one tile.
- A completion and an interrupt in one cycle on a held WAIT read (the
  completion wins) cannot be told apart at the ports, and no top-level test
  checks it.
- No test checks that a launch on another window can overtake an ACQ
  waiting out a NACK, and grant order after a NACK retry is checked at the
  top level only by top_probe_nack_pass.
- Some state outside the control path has no reset and is read only under a
  reset valid bit: the waiter's wake pass registers (next entry, fence
  pointer, wake-one flag), the range groups' age register and the range
  front end's stream operation and group-full registers.
- cmg_recovery_log keeps a drop-on-full FIFO of its own instead of cmg_fifo
  (with its own assertions).
- The four Murphi trace replays (top_murphi_rw_*) find the home's decisions
  by the rule names of its cover module, so on a top-level build with
  `COVERAGE=0` they fail at their first wait for a rule. They and
  top_rw_poison_late_active and the reader-writer tile-reset tests read
  signals inside the small build's home and NEXT registers, so they run on
  the small build only.
- top_murphi_rw_reader_grants_writer never resets the first writer before
  the closing writer's ACQ reaches the home, so the order in which the ACTIVE
  arrives first is not exercised there, and in the three replays with a
  reset the first writer is reset while holding, where the traces reset it
  while it still waits for its grant, which the ports cannot force.
- The reference model accepts any ErrPoisonEvicted record for a lock once
  it could have been evicted, and in random traffic it checks group order and
  the lower bounds of DRAIN_GRANT and WAIT_SUM only on locks whose queue
  order is certain. Elsewhere it checks a writer alone, one reader group at a
  time and poison. It has no check that a gated window is woken at its
  grant, so a lost wake shows only as the test's cycle watchdog.
- The checks that no signal crosses the CHI port's reset boundary between
  clock edges run in zero-delay simulation, so they cover the crossings
  and cycles that the tests reach. No static reset-domain-crossing tool was
  run on either build.
- The port's gate-level reset check sends no request, so a flop that matters
  only with a tracker entry in use is not reached, and it takes rst_ni and
  chi_rst_ni together, never one alone. It is zero-delay without SDF.
- top_chi_stress reads the AMO unit's answer handshake inside the small
  build's slice to show the stall by the mesh, which no port shows, so that
  part runs on the small build only. top_chi_throughput drives tile AMOs
  only at slice 0, so the shared rates are measured at that slice alone.
- qlock_rw_active_ignored shows an ignored ACTIVE(open) only by sending a
  stray one that the home must ignore, because in legal traffic the ACTIVE(k,
  W) that follows sets the same state.
