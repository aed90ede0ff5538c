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

The design is described in `doc/`: the interface specification
(`interface.rst`) gives everything seen at the ports and registers, the
microarchitecture manual (`microarchitecture.rst`) the units, messages and
budgets, `design_review.rst` the faults found in the plan and what covers
them, and `verification.rst` the test plan. `include/cmg_sync.h` is the C
register header for the APB registers and the command page.

## Builds

| build | top | tiles | mesh | home slices |
|---|---|---|---|---|
| small | `cmg_small` | 16 | 4x4 | 2 |
| large | `cmg_large` | 64 | 8x8 | 8 |

Both are `cmg_top` with one of the two presets of the configuration struct
`cmg_cfg_t` in `rtl/cmg_pkg.sv`. The RTL file list is `rtl/cmg.f`, and
simulation adds the macro model with `dv/cmg_sim.f`.

## Features in this release

- FIFO queue locks on both builds: acquire, release, release with clear
  poison, a TAIL per lock at its home and a NEXT register per waiter, direct
  tile-to-tile handoff, NACK and retry when a lock-table set is full,
  poisoned locks, and a clearing sweep of the lock tables after reset.
- The home never grants on a release, which closes the race between a
  release and a forward still in flight (the distributed queue lock of "Fast
  and scalable lock methods for video coding on many-core architecture",
  Section 3, grants there).
- Address-range locks: 4 domains per slice with 32 held and 32 waiting
  ranges each, groups of up to 8 items granted all or nothing, nesting
  inside a range the tile holds, oldest-first wake passes among compatible
  groups and the capacity block of the interface specification.
- Far atomics on 16 KiB of SECDED-protected sync memory per slice: load,
  swap, add, and, or, xor, signed and unsigned min and max, and
  compare-and-swap on 32 and 64 bits, one per cycle per slice with a
  same-word bypass, single-bit correction with write-back, double-bit
  detection carried through the bypass, and ECC injection.
- Wait-on-address with 256 waiters per slice, kept in arrival order per
  word and half, woken one or all by the AMO that changes the word, and a
  wake-one that meets a reset tile handed on to the next waiter.
- Barriers: 64 per slice, any member count, sense reversal and one release
  per cycle.
- The full command page with 16 windows per tile, the blocking WAIT read,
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

Not built yet: coverage and `make pnr`.

## Running

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` with the waivers of `rtl/lint.vlt`, and slang, on both builds |
| `make elab` | Yosys `read_slang` of both builds, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | the SymbiYosys proof of credit conservation on a link |
| `make test` | every Verilator build of `dv/*/builds.lst` and every test of `dv/*/tests.lst` |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make model` | the Murphi models of the queue-lock protocol (rumur, outside CI) |
| `make synth` | ASAP7 synthesis of a whole build (`SYNTH_TOP`, cmg_large unless set), each distinct module once, timed by OpenSTA at the slow corner (outside CI) |
| `syn/run_synth.sh <unit>` | ASAP7 synthesis and floorplan-stage timing of one unit (outside CI) |

The test command is `make lint elab formal test` followed by `make mutants`,
which is what `.ci/run` calls after installing any missing tool.

## Measured results

Each figure names the test that printed it, run by `make test` unless a row
says otherwise. Targets are the customer's.

| quantity | target | measured | measured by |
|---|---|---|---|
| uncontended acquire, LOCK_ACQ W beat to RVALID of the WAIT read | at most 4h + 12 cycles | exactly 4h + 12 at h = 0 to 4 (12 to 28 cycles); the small build has no tile 5 or 6 hops from a home | top_acquire_latency |
| handoff, LOCK_REL W beat to wake of the gated waiter | at most 2h + 10 cycles, never through the home | 2h + 6 at h = 1 to 6; the home's ACQ counters do not move during a handoff | top_handoff_latency |
| all 16 tiles on one lock, 20-cycle hold | every waiter within 15 handoffs, worst wait printed | worst 15 handoffs, worst wait 599 cycles | top_fairness_small |
| all 64 tiles on one lock, 20-cycle hold | every waiter within 63 handoffs, worst wait printed | worst 63 handoffs, worst wait 2,671 cycles | top_fairness_large |
| AMO throughput, 8 tiles driving one slice | 1 per cycle per slice on distinct words, 1 per 2 cycles on one word | 1.000 per cycle on distinct words and 0.500 per cycle on one word, counted at the slice | top_amo_throughput |
| AMO unit alone, answer port ready | 1 per cycle on distinct words | 400 in 400 cycles on distinct words, 400 in 798 on one word | amo_throughput |
| C-Lock Section 3.5 scenario, T0 to T9 | gate order 3, 0, 2 and grant order 0, 2, 3, as the interface specification's table | gated in order 3, 0, 2 and granted in order 0, 2, 3 | top_range_c_lock |
| barrier release | one release per cycle to every arrived tile | 16 releases in 16 cycles, 64 in 64 | barrier_all, barrier_all_large |
| waiter answers | one per cycle | 64 wake-all answers in 64 cycles | waiter_rate |
| lease expiry after the first HOLDING cycle, limit L | between L and L + L/16 + 24 cycles | 416 cycles at L = 400 (queue lock), 311 and 319 at L = 300 (range groups) | top_lease_qlock, top_lease_range |
| network zero-load latency, injection to ejection | 2(h + 1) cycles | exactly 2(h + 1) for every pair, h = 0 to 6 on 4x4 and 0 to 14 on 8x8 | noc_small_latency, noc_large_latency |
| one class alone on a link | 1 flit per cycle | 200 flits in 200 cycles over 6 hops, each class | noc_small_stream |
| worst arbitration wait, grants of one output | local 14, north and south 13, east and west 11 | local 14, north 4, east 3, south 4, west 5 (4x4, saturated) | noc_small_arbitration_1 |
| queue-lock home, request to answer | 4 cycles | GRANT, FWD, REL_DONE and NACK in 4 cycles | qlock_latency |
| same-set operations back to back | 1 per cycle | 800 operations in 800 cycles | qlock_same_set |
| Murphi message model (3 tiles, 2 locks) | no violation | 558,231 states, no violation; the reference design's release rule fails in 7 steps | make model |
| Murphi home pipeline model | no violation | 648,470 states, no violation | make model |
| planted faults killed | 30 drawn across the units, survivors proved or at most two waived | 26 of 30 killed, 1 proved equivalent by eqy (M18), 2 waived as equivalent by reading (M07, M12), 1 open (M29) | make mutants, dv/csr/m18_eqy.sh |

Setup slack at the slow corner after synthesis and floorplan, 2,350 ps clock,
from `syn/run_synth.sh <unit>` (ASAP7, Yosys without ABC optimization, small
modules flattened into their parents, ideal clock, before placement), each
unit with its small-build parameters:

| unit | cells | worst setup slack | note |
|---|---|---|---|
| cmg_range_home | 256,681 | +301 ps | reg2reg +663 ps |
| cmg_waiter | 125,187 | +950 ps | run before answers owed to a purged tile were kept, a change that only removes gates |
| cmg_barrier | 68,094 | +997 ps | reg2reg +1,320 ps |
| cmg_tile_agent | 51,684 | +1.1 ps | reg2reg |
| cmg_noc_router | 41,318 | +1,018 ps | earlier run, RTL unchanged since |
| cmg_amo_unit | 14,965 and 18 macros | +425 ps | hold -5.2 ps on a port-to-port path, left to hold repair |
| cmg_csr | 10,012 | +218 ps | reg2reg +1,477 ps |
| cmg_recovery_log | 9,699 | +988 ps | |

`make synth SYNTH_TOP=cmg_tile_agent` keeps every submodule as its own
module and times the whole netlist: 49,819 cells and -608.1 ps, on a
66-level path from the AXI W slot through the window decode and the NEXT
registers. `make synth` of a whole build has not run to its end (see the
known issues), so the cell count and slack of cmg_small and cmg_large are
not measured. The unit counts put the small build above two million cells.

## Known issues

Failing tests and surviving mutants are listed in `dv/known_issues.lst`,
where they still run and are reported without failing CI.

| item | kind | reason |
|---|---|---|
| top_mixed_rst | failing test | the reference model takes ARG0 as zero after rst_ni, but ARG0 has no reset, so a RANGE_ADD whose ARG0 write was cut by the reset is predicted MISUSE while the design queues or grants the group. The model is wrong, the design is not known to be. |
| top_wait_full | failing test | the reference model's search for a serial order of one word gives up after 2,000,000 states when 16 waits and a wake-all AMO meet on that word, and reports that as an error. No design fault is shown by it. |
| M29 | surviving mutant | an extra loop pass reads an out-of-range domain bank for domain 0; range_random sees no difference, and neither a killing test nor a proof is in place |
| M07, M12 | waived mutants | equivalent by reading, reasons in `dv/mutants/waivers.tsv`; not proved |
| cmg_tile_agent timing | missed target, second attempt | best figure +1.1 ps, flattened, by `syn/run_synth.sh cmg_tile_agent`; -608.1 ps with every submodule kept, by `make synth SYNTH_TOP=cmg_tile_agent`. Registering the decoded W beat would cut the path but add a cycle to an uncontended acquire, which measures exactly at its 4h + 12 limit, so it was not done. |
| make synth of a whole build | check not finished | `make synth SYNTH_TOP=cmg_small` was stopped after 68 minutes while ABC was still mapping cmg_waiter; per-unit figures above come from `syn/run_synth.sh` |
| unit size | to decide before layout | the range home (256,681 cells), waiter (125,187) and barrier (68,094) are far past 40,000 cells, so `make pnr` must take them at reduced size, which needs their sizes made parameters |
| coverage, make pnr | checks not built | not in the flow yet |
| CI time | not measured for this landing | A rehearsal of `.ci/run` on a clean clone spent about 30 minutes in lint, elab, formal and the Verilator builds while other jobs shared the 8-core machine, against the half-hour aim, and its test step did not run because the queue-lock bench's file list lacked the new units (fixed since). The full time of the suite is therefore unknown. `--output-split` did not shorten the builds, and keeping the range home's entry loops as loops cut a slice's largest generated C++ file from 57 MB to 14 MB. |
| interrupt status bit 1 | behaviour to note | the error bit is set in every cycle the error log is non-empty, so writing 1 clears it only once the log is empty |

Weaknesses found by reading or by the benches, not yet covered:

- The top-level reference model does not track lock-table occupancy, so
  NACKs and evictions are checked by the unit bench of the home
  (qlock_nack, qlock_poison) and not predicted at the top level.
- The reference model checks the final code of a range group but not that a
  predicted grant arrives promptly; only the tests' own gating and STATUS
  checks catch a late grant.
- WAIT_SUM stays far below 2^32 in simulation, so the test of a torn
  WAIT_SUM read never sees a carry into the high half.
- A PURGE that removes only waiting range groups starts no wake pass, so a
  younger group blocked behind them is looked at again only at the next
  RANGE_END in the domain. This is a delay, not a deadlock, because the
  groups that hold the domain end in time.
- The Verilator testbench of the whole design inlines every test into a
  few large coroutines, so a top-level build takes minutes and several GB
  (8 minutes and 2.6 GB for top_small, 21 minutes and 4.4 GB for top_large
  on a loaded 8-core machine).
