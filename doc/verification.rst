===============================
Camiguin-SYNC verification plan
===============================

Camiguin-SYNC is verified at three levels: unit testbenches for the units
whose behaviour is hardest to reach from the ports, a top-level testbench
that drives the small and large builds through their ports, and Murphi
models of the queue-lock protocol. Expected values come from one
transaction-level reference model written from the Camiguin-SYNC interface
specification, or from an independent implementation, and never from the
design. Where the model and the RTL disagree, the specification decides
which one is fixed.

Testbench structure
===================

Every testbench is module-based SystemVerilog with tasks, built by Verilator
with assertions on, timing, and random initial values
(``--x-assign unique --x-initial unique``). Stimulus is random with
``$urandom`` from a ``+seed=<n>`` plusarg with a fixed default, and every
test line fixes its seed. A test prints ``TEST PASSED`` as its last line, or
``TEST FAILED:`` with a reason and stops with ``$fatal``. Every test has a
cycle watchdog that fails it.

The bus-functional models are shared by the benches:

================  =============================================================
model             role
================  =============================================================
cmg_axi_master    AXI4 manager per tile, with bursts of every type, narrow and
                  partial-strobe beats, several IDs in flight and random
                  VALID and READY gaps
cmg_apb_master    APB4 requester for the configuration port
cmg_clk_ctrl      clock controller per tile, with random latencies for
                  wait_ack, clock stop, restart and wait_ack drop, and a check
                  that no AXI handshake happens while the core clock is stopped
================  =============================================================

The reference model (``cmg_ref_model``) is one SystemVerilog module of tasks
and arrays, written from the interface specification alone. It holds per
tile the window states, STATUS, RESULT and poison, and per lock its holder
and its queue of waiters. The top-level bench feeds it every launch it
makes, and it predicts every status code and checks every completion. The
order in which concurrent ACQs from different tiles reach a home is free, so
the model checks mutual exclusion, exactly one grant per acquire, nothing
pending at the end and the poison mark on every grant, and it checks the
grant order only where the specification makes it certain: waiters whose
ACQs are launched far enough apart at zero load, and the queue that remains
after a tile leaves it by reset. Lock-table occupancy is not modelled, so
NACKs and evictions are not predicted at the top level. The range, AMO,
waiter and barrier parts of the model join with their units.

Units and their benches
=======================

=======  ====================================  ===================================================
area     device under test                     what the bench does
=======  ====================================  ===================================================
header   cmg_pkg and the C register header     compares every header constant with the package,
                                               or with the interface tables where the package
                                               has no such constant, and the lock hashes and
                                               placement with a C implementation of the
                                               interface formulas
front    cmg_axi_sub and cmg_gate_ctl          random bursts against a register model, gate
                                               entry with completion, interrupt, VALID and tile
                                               reset at every cycle of the handshake
agent    cmg_tile_agent                        launch checks, window states, NEXT register
                                               transitions, recovery sequence, with a scripted
                                               network on the other side
noc      cmg_noc_router, cmg_noc_ni            random traffic on a mesh with a scoreboard per
                                               class and endpoint pair, zero-load latency, one
                                               class alone at full rate, the arbitration bound
qlock    cmg_qlock_home inside cmg_slice       every home action, same-set bypasses, NACK,
                                               eviction, sweep, purge, unsupported requests
csr      cmg_csr and cmg_recovery_log          register map, reset values, PSLVERR cases,
                                               counters, error log, reset
top      cmg_small and cmg_large               the reference model against the whole design
=======  ====================================  ===================================================

Each area lists its Verilator builds in ``dv/<area>/builds.lst`` and its
tests in ``dv/<area>/tests.lst``. The range home, AMO unit, waiter and
barrier are not built in this release, so their benches and their part of
the top-level suite are not written, and at the top level their operations
are checked to complete with UNSUPPORTED.

Invariants
==========

============================================  =====================================================
invariant                                     where it is checked
============================================  =====================================================
at most one holder per lock                   top-level scoreboard on the hold bit of every
                                              window, Murphi message model
no two overlapping held ranges                reference model after every range grant (not built)
grants in request order per lock              reference model where the order is certain (see
                                              above), Murphi message model
oldest first among compatible range waiters   reference model on every range grant (not built)
no lost or duplicated grant                   every accepted LOCK_ACQ completes exactly once, NEXT
                                              register assertions on unexpected messages, Murphi
no lost or duplicated wake                    clock controller model, gate-control assertions,
                                              every gated core must be woken
no lost or duplicated barrier release         reference model per episode (not built)
AMO results equal the home's serial order     reference model per word (not built)
exactly one token per lock                    Murphi message model
every network flit delivered once, in order   noc scoreboard per class and endpoint pair
============================================  =====================================================

Concurrent assertions at the end of every module check its handshakes, FIFOs
and local invariants in every simulation.

Corner cases
============

The requirements name these corner cases, and each gets a directed test:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - case
     - test
   * - a release racing a forward still in flight
     - top_release_races_forward, make model
   * - tile reset while holding a lock
     - top_tile_reset_holding
   * - tile reset in the middle of a queue
     - top_tile_reset_queued
   * - a 1-byte range inside a held 4-byte range
     - planned, range home not built
   * - back-to-back same-word AMOs through the bypass with a corrected ECC error
     - planned, AMO unit not built
   * - wake-all arriving during a clock-gate entry handshake
     - planned at the top level, waiter not built. front_gate_completion and top_gate_entry_race place a lock completion in every cycle of the entry.
   * - the four-core scenario of "C-Lock: Energy- and Performance-Efficient Data Synchronization for Multicore Embedded System" (Section 3.5), with grant order 0, 2, 3 and gate order 3, 0, 2
     - planned, range home not built

Resets are tested alone, in mid-traffic and with an access in the first
cycle after they end: rst_ni in top_rst_mid_traffic, each tile_rst_ni in
top_tile_reset_holding and top_tile_reset_queued, and both from random
initial state in top_random_init and qlock_sweep.

Top-level tests
===============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it does
   * - top_acquire_latency
     - Uncontended acquire from every tile to a lock on every slice, measured at the ports against 4h + 12 and printed.
   * - top_handoff_latency
     - Handoff between tile pairs at several distances with the waiter gated, against 2h + 10, checking that the home sees no request for the lock in between.
   * - top_release_races_forward
     - A REL that reaches the home after the FWD to the releaser has been sent, with the releaser then granting the successor.
   * - top_next_reuse_after_rel
     - The register of a raced release reused at once for another lock, checking that no stale answer reaches it.
   * - top_nack_full_set
     - Five locks of one set on one slice, the fifth NACKed and retried until a way frees.
   * - top_random_locks
     - Random acquires and releases from every tile on a few locks.
   * - top_fairness_small
     - All 16 tiles on one lock with a 20-cycle hold, each granted within 15 handoffs, worst wait printed.
   * - top_fairness_large
     - The same with 64 tiles and 63 handoffs.
   * - top_gated_waiters
     - Every waiter gated on its WAIT read and woken at its grant.
   * - top_rst_mid_traffic
     - rst_ni in mid-traffic, then an access in the first cycle after it.
   * - top_random_init
     - Start from random state and check that no ACQ is NACKed on an empty table after the sweep.
   * - top_tile_reset_holding
     - Tile reset while holding locks, under both recovery policies, then an access in the first cycle after it.
   * - top_tile_reset_queued
     - Tile reset while waiting in the middle of queues and in NACK backoff.
   * - top_gate_entry_race
     - Completion at every cycle of the gate entry, controller latencies 0 to 3, RREADY held high while gated.
   * - top_interrupt_while_gated
     - Doorbell while gated, held read answered PENDING, WAIT read again after the handler.
   * - top_axi_other_transfer_open
     - Gate entry attempted with other AXI transfers open.
   * - top_csr_access
     - Every APB register through the top, PSLVERR cases and reset values.

Unit tests named in the design review are noc_small_random_1, noc_small_latency,
noc_small_stream, noc_small_arbitration_1, front_random_1,
front_gate_completion, agent_core_fwd_orders, qlock_random,
qlock_sweep and header_check.

Cover points
============

The following must each be reached at least once by make test:

* every NEXT register transition of the microarchitecture's state table,
  including FWD before GRANT, NACK in ABANDONED and GRANT in ABANDONED,
* every row of the home action table, and the same-set bypass from each of
  the two writes in flight,
* a REL dropped at the home because a FWD crossed it,
* a poisoned entry evicted, and a poisoned lock granted and then cleared,
* every launch register in every window state, every status code that this
  release can return, and every SLVERR cause,
* every burst type with narrow and partial-strobe beats, and exclusive
  accesses,
* gate entry cancelled by completion, by interrupt and by a VALID, wake
  raised by a tile reset with wait_ack high, and the R beat of the held read
  delivered after wake,
* each recovery state entered with traffic in flight, and an access in the
  first cycle after each reset,
* a credit counter at zero for each class, and all five inputs of one
  router output contending,
* the error log full with a record dropped, and every counter saturated.

Cover points of the units not built yet (range nesting, capacity block set
and cleared, FULL on arrival and in a pass, every AMO kind on both sizes with
every wake mode, the ECC bypass, waiter table full, barrier with one member)
join the plan with those units.

Model checking
==============

The queue-lock protocol is checked with rumur before and beside its RTL.
make model runs the models outside CI:

* qlock_msg is the message model: 3 tiles with 2 NEXT registers each, 2
  locks, a home with a one-way set so that NACKs occur, both recovery
  policies and a tile reset in every state. Each class is a FIFO per source
  and destination, and a message that a state does not expect is an error.
  It checks mutual exclusion, grants in the home's acceptance order, exactly
  one token per lock, that TAIL names a live register, that a kept entry
  carries its poison mark, that a quiescent state is clean, and that every
  lock can become free again. Deadlock is rumur's own check, with the
  quiescent state as the only allowed end. The
  number of acquires, the number of resets and the channel depths are
  bounded by constants at the top of the model, to keep the run under five
  minutes.
* the same model with the reference design's release rule (the home grants
  TAIL on a release from another tile) must report a violation, and its
  counterexample is the case behind top_release_races_forward.
* qlock_home_pipe is the cycle-level model of the lock home pipeline with
  its same-set bypass, checking that every request sees the set as left by
  the requests before it.

Make targets
============

========== ==================================================================
target     runs
========== ==================================================================
make test  builds every line of every ``dv/*/builds.lst`` and runs every line
           of every ``dv/*/tests.lst``, failing on any test that fails and is
           not listed in ``dv/known_issues.lst``
make model the Murphi models above, outside CI
make lint  Verilator ``-Wall`` with the waivers of ``rtl/lint.vlt``, and slang,
           on cmg_small and cmg_large
make elab  Yosys reads the whole design of each build and fails on an
           unintended latch, combinational loop, undriven or multiply driven
           net
========== ==================================================================

make formal runs the SymbiYosys proof of credit conservation on one link of
one class: the credits held upstream, the flit on the link, the credit on its
way back and the flits in the downstream buffer always add up to the buffer
depth. It is an unbounded proof by k-induction of depth 8, read through
read_slang with the property written as an immediate assertion, and the same
property runs as concurrent SVA on every link of the noc benches.

make mutants applies each row of ``dv/mutants/mutants.tsv`` to a copy of the
RTL and runs the row's test against it. The rows are deliberate test bugs,
never part of the product. ``dv/mutants/draw.sh`` draws the lines with shuf
from a seed and picks each fault from a fixed list of operators, and
``dv/mutants/draws.sh`` records every draw in order. The 30 rows are shared
by unit size (``dv/mutants/shares.tsv``), and a unit's rows run in CI from
the landing in which its own tests pass (``dv/mutants/enabled.lst``). A row
counts as killed when its test fails, its cycle watchdog included, and a
build error or a wall-clock time-out is not a kill. A survivor gets a new
test or a proof of equivalence, and at most two are waived in
``dv/mutants/waivers.tsv`` with a reason.

Coverage joins CI once every unit runs at the top level, and make pnr and
make synth run for a release.

Status
======

Every area above has its bench, and the top-level bench runs the queue-lock
suite on both builds. The figures measured so far, the mutant results and
the tests that fail are listed with their reasons in the README, under
measured results and known issues. The range, AMO, waiter and barrier parts
of the plan wait for their units. No coverage run has been made, so the
cover points above are a plan and their reach is not measured.
