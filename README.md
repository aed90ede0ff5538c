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
- The full command page with 16 windows per tile, the blocking WAIT read,
  interrupt status and enable, and every AXI4 burst type with narrow and
  partial-strobe beats.
- The clock-gate handshake with wake priority, cancellation on an early
  completion or on other AXI traffic, and interrupt delivery to a gated core.
- Tile reset: held locks are released (or poisoned, by policy), a waiting
  tile leaves the middle of a queue without reordering it, and every slice
  is purged before the port reopens.
- The APB4 register block with per-slice acquire, contention and wait-time
  counters, a doorbell interrupt and the error log.
- A 5-port mesh router with three virtual channels, credit flow control and
  a 2-cycle hop, and network interfaces that add no cycle at zero load.

Not built yet: far atomics with the SECDED sync memory, wait-on-address,
range locks and barriers (their requests complete with status UNSUPPORTED),
lease timers, coverage, `make pnr` and `make synth`.

## Running

| command | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` with the waivers of `rtl/lint.vlt`, and slang, on both builds |
| `make elab` | Yosys `read_slang` of both builds, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make formal` | the SymbiYosys proof of credit conservation on a link |
| `make test` | every Verilator build of `dv/*/builds.lst` and every test of `dv/*/tests.lst` |
| `make mutants` | the planted faults of `dv/mutants/mutants.tsv`, each on a copy of the RTL against its test |
| `make model` | the Murphi models of the queue-lock protocol (rumur, outside CI) |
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
| all 16 tiles on one lock, 20-cycle hold | every waiter within 15 handoffs, worst wait printed | worst 15 handoffs, worst wait 603 cycles | top_fairness_small |
| all 64 tiles on one lock, 20-cycle hold | every waiter within 63 handoffs, worst wait printed | worst 63 handoffs, worst wait 2,671 cycles | top_fairness_large |
| AMO throughput | 1 per cycle per slice on distinct words | not measured, AMO unit not built | |
| network zero-load latency, injection to ejection | 2(h + 1) cycles | exactly 2(h + 1) for every pair, h = 0 to 6 on 4x4 and 0 to 14 on 8x8 | noc_small_latency, noc_large_latency |
| one class alone on a link | 1 flit per cycle | 200 flits in 200 cycles over 6 hops, each class | noc_small_stream |
| worst arbitration wait, grants of one output | local 14, north and south 13, east and west 11 | local 14, north 4, east 3, south 4, west 5 (4x4, saturated) | noc_small_arbitration_1 |
| queue-lock home, request to answer | 4 cycles | GRANT, FWD, REL_DONE and NACK in 4 cycles | qlock_latency |
| same-set operations back to back | 1 per cycle | 800 operations in 800 cycles | qlock_same_set |
| Murphi message model (3 tiles, 2 locks) | no violation | 558,231 states, no violation; the reference design's release rule fails in 7 steps | make model |
| Murphi home pipeline model | no violation | 648,470 states, no violation | make model |
| planted faults killed | 30 drawn across the units, survivors proved or at most two waived | 15 of the 18 drawn so far killed, 2 waived as equivalent, 1 open | make mutants |

Setup slack at the slow corner after synthesis and floorplan, 2,350 ps clock,
from `syn/run_synth.sh` (ASAP7, Yosys without ABC, ideal clock, before
placement):

| unit | cells | WNS |
|---|---|---|
| cmg_noc_router | 41,318 | +1,018 ps |
| cmg_slice (queue-lock home and 8 macros) | 12,357 | +338 ps |
| cmg_csr | 5,581 | +166 ps |
| cmg_tile_agent | 44,103 | -124 ps, measured before the window grant was moved off the write-decode path; not run again since |

## Known issues

Failing tests and surviving mutants are listed in `dv/known_issues.lst`,
where they still run and are reported without failing CI. No test fails at
present.

| item | kind | reason |
|---|---|---|
| M18 | surviving mutant | makes COUNTER_CLEAR readable, whose read data is zero in either version. It looks equivalent by reading, but the eqy proof did not pass and no proof is in place. |
| M07, M12 | waived mutants | equivalent by reading, reasons in `dv/mutants/waivers.tsv`; not proved |
| AMO throughput | unmeasured target | the AMO unit is not built |
| cmg_tile_agent timing | missed target | -124 ps at the slow corner before the grant-path change, not run again since |
| far atomics, SECDED sync memory, wait-on-address, range locks, barriers | features not built | their requests complete with status UNSUPPORTED |
| lease timers | feature not built | LEASE_LIMIT has no effect |
| coverage, make pnr, make synth | checks not run | not built into the flow yet; `syn/run_synth.sh` times single units only |
| CI time | target missed | `.ci/run` took about 19 minutes on an 8-core machine (about 9 of them in the Verilator builds and 8 in the tests, most of those in the 8x8 mesh latency sweep), against the ten-minute aim |
| interrupt status bit 1 | behaviour to note | the error bit is set in every cycle the error log is non-empty, so writing 1 clears it only once the log is empty |

Weaknesses found by reading or by the unit benches, not yet covered:

- The window generation number has 4 bits, so an answer that arrives more
  than 15 tile resets late would not be dropped.
- A tile reset during the recovery sequence of an earlier one, and a tile
  reset while a NEXT register is in NACK backoff under random traffic, are
  not tested (directed tests reach backoff only).
- A tile reset that is held low across the end of rst_ni takes effect two
  cycles after rst_ni ends, and the port could accept a transfer in those
  two cycles.
- WAIT_SUM_LO and WAIT_SUM_HI are read separately, so software can see a
  torn sum under traffic.
- The ECC_CTRL arm bit does not clear itself yet, because no unit uses it.
- The top-level reference model does not track lock-table occupancy, so
  NACKs and evictions are checked by the unit bench of the home
  (qlock_nack, qlock_poison) and not predicted at the top level.
- The flop mode of cmg_ram_1r1w is not exercised, because only the lock
  table uses the wrapper so far.
- The AXI READY and VALID outputs of a tile follow its wait_ack_i through
  logic, and the network interface's injection path is combinational from
  the endpoint into the router, which the port budgets of the layout must
  allow for.
