===============================
Camiguin-SYNC verification plan
===============================

Camiguin-SYNC is checked at four levels: unit testbenches for the units whose
behaviour is hardest to reach from the ports, a top-level testbench that
drives the small and large builds through their ports, SymbiYosys proofs of
single units, and Murphi models of the queue-lock protocol. Expected values
come from one transaction-level reference model written from the Camiguin-SYNC
interface specification, or from an independent implementation, and never from
the design. Where the model and the RTL disagree, the specification decides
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

The unit benches of the AMO unit, queue-lock home, range home, barrier and
waiter share their clock, reset, plusarg and flit helpers
(``dv/common/cmg_unit_tb.svh``), and both network benches take their port
numbers from ``dv/common/cmg_noc_tb_pkg.sv``.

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
after a tile leaves it by reset. The model keeps the locks of every
lock-table set that may hold a way. It accepts a NACK only while the set of
one of the tile's acquires could be full of held or waited-for locks in some
legal order, and an evicted poisoned lock only after its set could have been
full with another lock waiting for a way. The model also
holds, per domain, the held and waiting range groups with their age and the
capacity block, per slice the sync words and the waiters on each word in
arrival order, per barrier the arrivals of the running episode, and per
slice the counters. ARG0 and ARG1 read zero after rst_ni and after a tile
reset, and the model clears them on both.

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
                                               eviction, sweep, purge
range    cmg_range_home                        rows R1 to R4 and cases 5 and 6 directed, random
                                               groups of 1 to 8 items with nesting, purges and
                                               rst_ni, against a model of held and waiting groups
amo      cmg_amo_unit with a waiter stand-in   every opcode on both sizes, the bypass, single and
                                               double ECC injections, the zeroing sweep, rates
waiter   cmg_waiter fed as by the AMO unit     per-word lists, half-word lanes, wake-one order,
                                               wake-all, FULL, purge from a list, WAKE_RETURN,
                                               the room protocol, one answer per cycle
barrier  cmg_barrier, 16 and 64 tiles          episodes, m = 1, early next-episode arrivals,
                                               MISUSE, purge of a member, rst_ni, release rate
csr      cmg_csr and cmg_recovery_log          register map, reset values, PSLVERR cases,
                                               counters, error log, reset
top      cmg_small and cmg_large               the reference model against the whole design
=======  ====================================  ===================================================

Each area lists its Verilator builds in ``dv/<area>/builds.lst`` and its
tests in ``dv/<area>/tests.lst``.

The range, amo, waiter, qlock and barrier areas also build their bench at
``CmgCfgReduced`` (``<area>_reduced``) and run random and table-full seeds
there, so that no home-unit size is hard-wired. The top-level bench has a
third build, ``top_reduced``, whose home slices have 16 sets of 2 ways, and
top_random_locks_reduced runs on it until at least 1,000 ACQs have been
NACKed and retried.

The network latency tests (noc_small_latency, noc_large_latency) send one
response for every ordered pair of agents, a node to itself included, a
request from every agent to every slice, and a forward and a response from
every slice to every agent. That is 352 flits on the 4x4 mesh and 5,632 on the
8x8 mesh. Flits whose XY paths share no router input port, output port or link
cannot meet, so the bench packs the flits greedily, longest path first, into
rounds of disjoint paths. It computes every path from the XY rule itself and
checks each round for disjointness before sending it. A round is sent only
when the mesh is idle, with every buffer empty and every credit returned, and
every flit in it must arrive exactly 2(h + 1) cycles after its injection
handshake. The test fails on any flit that is late, early or never measured.
Each test prints its round count, which is 50 rounds (505 cycles) on the 4x4
mesh and 254 rounds (4,581 cycles) on the 8x8 mesh in make test.

The following tests check the range home's PURGE pass, the barrier's tag RAM
(later cases 7 and 9 of the design review), the reset value of ARG0 and ARG1,
the launches that a window refuses, and the reads of WAIT_SUM, WAIT_MAX and the
waiter table at their limits:

====================================  ==============================================
test                                  what it checks
====================================  ==============================================
range_purge_wake, range_purge_wake_2  a PURGE that removes only a waiting group, or a
                                      held group in one domain and a waiting group in
                                      another, starts the wake pass that grants the
                                      group behind it
range_wake_latency                    the release-to-grant bound of the interface
                                      specification at the range home, k = 1 to 8
top_range_purge_unblock,              the same two cases at the ports, with a tile
top_range_purge_two_domains           reset instead of a PURGE request
agent_core_arg_reset,                 ARG0 and ARG1 read zero after rst_ni and after a
agent_tile_arg_reset                  tile reset, and a RANGE_ADD with no ARG0 written
                                      ends MISUSE
barrier_tag_rows,                     episodes of one barrier piling up behind a
barrier_tag_rows_large                stalled answer port, with the tag-row hold
csr_small_sum_carry,                  every 64-bit read of WAIT_SUM across a carry
csr_large_sum_carry                   into the high half and at saturation is a value
                                      the sum held
top_wait_full_words                   all 256 waiter entries of one slice in use on 4
                                      words, 64 waits answered FULL
csr_small_wait_max,                   WAIT_MAX preset just below the top keeps the
csr_large_wait_max                    largest wait, reaches all ones and stays there
top_window_misuse                     every launch that a COLLECTING window or one
                                      holding a range group refuses answers SLVERR
                                      and has no effect, on three tiles, and the
                                      window takes every launch afterwards
====================================  ==============================================

Invariants
==========

============================================  =====================================================
invariant                                     where it is checked
============================================  =====================================================
at most one holder per lock                   top-level scoreboard on the hold bit of every
                                              window, Murphi message model
no two overlapping held ranges                reference model after every range grant, range home assertion
grants in request order per lock              reference model where the order is certain (see
                                              above), Murphi message model
oldest first among compatible range waiters   reference model on every range grant
no lost or duplicated grant                   every accepted LOCK_ACQ completes exactly once, NEXT
                                              register assertions on unexpected messages, Murphi
no lost or duplicated wake                    clock controller model, gate-control assertions,
                                              every gated core must be woken
no lost or duplicated barrier release         reference model per episode, barrier assertions
AMO results equal the home's serial order     reference model per word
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
     - top_range_byte_in_word
   * - back-to-back same-word AMOs through the bypass with a corrected ECC error
     - top_amo_ecc_bypass, amo_ecc_single
   * - wake-all arriving during a clock-gate entry handshake
     - top_wait_gate_race (every cycle of the entry, controller latencies 0 to 3)
   * - the four-core scenario of "C-Lock: Energy- and Performance-Efficient Data Synchronization for Multicore Embedded System" (Section 3.5), with grant order 0, 2, 3 and gate order 3, 0, 2
     - top_range_c_lock

Resets are tested alone, in mid-traffic and with an access in the first
cycle after they end: rst_ni in top_rst_mid_traffic, top_range_rst_mid_traffic,
top_amo_rst_mid_traffic and top_mixed_rst, each tile_rst_ni in
top_tile_reset_holding, top_tile_reset_queued, top_range_tile_reset,
top_wait_tile_reset and top_mixed_tile_reset (a lock holder, a queued
waiter, an AMO issuer, an address waiter, a range holder and a barrier
member), and both from random initial state in top_random_init,
top_amo_random_init and qlock_sweep.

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
   * - top_random_locks_reduced
     - Random acquires and releases on the reduced build's 16 sets of 2 ways, until at least 1,000 ACQs have been NACKed and retried, with every NACK and eviction checked against the model's sets.
   * - top_murphi_fwd_to_abandoned, top_murphi_nack_to_abandoned, top_murphi_backoff_reset
     - Tile reset of a waiting register under both policies, of one whose ACQ is NACKed and of one in backoff, each followed by eight acquires that must all complete.
   * - top_murphi_release_before_fwd, top_murphi_reuse_in_order
     - A release that reaches the home before the FWD to the releaser, and a register reused for the same lock while its REL is in flight, with the later waiters checked to stay waiting.
   * - top_murphi_pipe_merge_stage1, top_murphi_pipe_merge_stage2, top_murphi_sweep_end
     - ACQs of one lock from two or three tiles one hop from the home, launched 0 to 6 cycles apart so that they meet in each stage of the home pipeline, and ACQs launched in the first cycle after rst_ni from random table contents, which must be granted after the sweep and not NACKed.
   * - top_murphi_rw_evict_busy_entry
     - Under the poison policy, tile 3 holds L exclusive and tile 5 waits shared and is reset. Tile 6 holds the other three ways of the set of L. Tile 3 is reset with its ACTIVE held back, and tile 6 then acquires a fifth lock of the set. That ACQ must be NACKed until the ACTIVE has reached the home and then evict L, with one ErrPoisonEvicted record, and both reset tiles must complete eight acquires.
   * - top_murphi_rw_reader_rel_no_poison
     - The same handoff with no full set. Tile 6 acquires L shared after the abandoned reader's REL and before the ACTIVE, and must be granted by the home with poison 1. A writer after it must also see poison 1.
   * - top_murphi_rw_reader_grants_writer
     - Under the release policy, tile 3 holds L, tile 5 waits shared and tile 6 queues exclusive behind it. Tile 3 is reset 0 to 24 cycles (in steps of 3) after tile 6's launch. Tile 5 must hold alone while tile 6 stays PENDING, and tile 6 is granted after tile 5 releases. At least one step must have the home take the ACTIVE(open) after the group was closed.
   * - top_murphi_rw_early_drain_grant
     - Tile 3 holds L, and tiles 4 (shared) and 6 (exclusive), both one hop from the home, launch 1 to 4 cycles apart. Neither is granted while tile 3 holds, tile 4 then holds alone, and tile 6 is granted after it releases. In every step the home must open the group and then close it.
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
   * - top_range_c_lock
     - The four-core scenario of C-Lock Section 3.5, T0 to T9, with the cores gated while they wait.
   * - top_range_byte_in_word, top_range_nesting
     - A 1-byte range inside a held 4-byte range, of the same and of another tile, and nesting (row R1).
   * - top_range_launch_checks, top_range_misuse_discarded
     - Every RANGE_ADD and RANGE_BEGIN MISUSE case, and a MISUSE after items were discarded.
   * - top_range_end_race, top_range_fill_mid_group, top_range_cap_starve, top_range_full_holder, top_range_block_between_passes
     - Rows R2, R3 and R4 and cases 5 and 6 of the design review.
   * - top_range_random_overlap
     - Random groups of 1 to 8 items on few domains with nesting and mixed sizes, with backpressure.
   * - top_range_tile_reset, top_range_rst_mid_traffic
     - Tile reset of a range holder and of a range waiter, and rst_ni, in mid-traffic.
   * - top_barrier_all, top_barrier_all_large, top_barrier_episodes, top_barrier_misuse, top_barrier_next_during_release, top_barrier_next_during_release_large
     - All 16 and all 64 tiles, m = 1, back-to-back episodes, MISUSE, and a tile arriving for the next episode while releases are still sent.
   * - top_amo_random_few, top_amo_random_many, top_amo_random_large
     - Random AMOs of every opcode, both sizes and mixed wake modes to few and to many words, checked against the home's serial order.
   * - top_amo_throughput
     - Eight tiles driving one slice, on distinct words and on one word, rates printed against their targets.
   * - top_amo_ecc_bypass, top_amo_rst_mid_traffic, top_amo_random_init
     - Row A1, rst_ni in mid-traffic, and a start from random state hidden by the zeroing sweep.
   * - top_wait_wake, top_wait_full, top_wait_gate_race, top_wait_tile_reset
     - Row A2, wake-one order, wake-all, mismatching values, a full waiter table (large build), wake-all in every cycle of the gate entry, and tile reset of a waiter and of a tile whose wake-one is in flight.
   * - top_lease_qlock, top_lease_range, top_lease_off_restart
     - Lease expiry of a queue lock and a range group with both interrupts (row V1), and LEASE_LIMIT 0 and rewrites.
   * - top_errlog_overflow
     - The error log filled past its depth, with the drop count.
   * - top_mixed_small, top_mixed_large, top_mixed_rst, top_mixed_tile_reset
     - Mixed random traffic of every operation with backpressure and gated cores, and each reset alone in it.
   * - top_counters_all, top_counters_wait_sum
     - Every per-slice counter against the model after mixed traffic, and WAIT_SUM read under traffic.
   * - top_read_race
     - STATUS and WAIT reads presented in the same cycle as an AMO launch on a window left OK, with a racing SWAP from another tile, both RESULT values checked against the two serial orders.
   * - top_probe_nack_pass, top_probe_launch_order, top_probe_poison_race, top_probe_doorbell_clear
     - An ACQ granted past a tile in NACK backoff, one tile's AMOs and WAITs on one word kept in launch order, the poison bit of a release racing an ACQ on both the home and the forward path, and a doorbell swept against a clear of IRQ_STATUS.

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
* each recovery state entered with traffic in flight, a range group held by
  a reset tile removed by the PURGE at its home, and an access in the first
  cycle after each reset,
* a credit counter at zero for each class, and all five inputs of one
  router output contending,
* the error log full with a record dropped, and every counter saturated,
* range nesting, the capacity block set and cleared, FULL on arrival and in
  a wake pass, every AMO kind on both sizes with every wake mode, the ECC
  bypass, the waiter table full, and a barrier with one member.

Formal proofs
=============

make formal runs every line of ``dv/formal/proofs.lst`` with SymbiYosys,
``FORMAL_JOBS`` at a time (one unless set), and prints each proof's name,
mode, depth, verdict, run time and CPU time. Anything but a
pass fails the target: a counterexample, an induction that does not close
(UNKNOWN), a tool error, and a run longer than 900 seconds
(``FORMAL_TIMEOUT``). Yosys reads the RTL through read_slang, which takes
immediate assertions and one-expression ``assert property`` only, so every
property is written twice. The harness under ``dv/formal/<area>/``
instantiates the unit at ``CmgCfgReduced``, adds the shadow state the
property needs and states it as immediate assertions. For the router, the
queue-lock home, the AMO unit, the waiter and the range home, a bind module
(``cmg_<unit>_props``) states the same properties as concurrent SVA and is
compiled into the unit's Verilator bench through its file list, so they also
run at the full sizes.

Harnesses build their requests from a few free fields and constants, so that
the unused bits of every register fold away, and they restrict addresses to a
few values where noted. Units with a clearing sweep are started in the state
the sweep leaves (pipeline and queues empty, memory zero), because the sweep
is longer than any useful bound. The sweep itself is checked in simulation
only (qlock_sweep, amo_sweep and the random-init top-level tests). Where a
harness replaces ``cmg_ram_1r1w`` by ``dv/formal/cmg_ram_1r1w_row0.sv``, the
stand-in stores row 0 alone and asserts that every read addresses row 0.

.. list-table::
   :header-rows: 1
   :widths: 16 18 48 18

   * - proof
     - unit
     - property
     - mode and depth
   * - noc_credit
     - cmg_noc_output and cmg_noc_input on one link
     - The credits held upstream, the flit on the link, the credit on its way
       back and the flits in the downstream buffer add up to the buffer depth
       for each class.
     - k-induction, 8
   * - noc_fifo_order
     - cmg_fifo, 4 entries
     - One tagged entry leaves after exactly the entries that were ahead of it,
       with its data unchanged, and stays in the buffer until it leaves.
     - k-induction, 4
   * - noc_arbiter
     - cmg_noc_rr_arb
     - At an output arbiter whose requests come from k inputs, a waiting input
       sees at most k - 1 grants to others before its own. At a class arbiter
       whose grants may be refused, at most two turns of other classes start
       while a class waits.
     - k-induction, 8
   * - noc_switch
     - cmg_noc_router at node (1, 1)
     - Every class buffer holds only its own class and the XY route of every
       entry. An input pops exactly the head of its picked class and only
       when the output of that route grants it. An output grants at most one
       input, and its link carries exactly the granted flit one cycle later.
     - k-induction, 3
   * - qlock_home
     - cmg_qlock_home (16 sets of 2 ways), four tiles that follow the NEXT
       register rules in both modes on one lock, and free requests on three
       more lock words of its set
     - At most one entry, so one TAIL, per lock word. A writer's REL never
       produces a GRANT or a FWD, and a reader's REL or an ACTIVE at most a
       GRANT to the recorded drain writer. A writer is granted by the home
       only with no reader counted, and a reader never behind a writer or a
       drain writer. c, the group size and the closure count equal the
       harness's own counts of its groups, and only an idle way is evicted.
       The decide stage sees the set as the operations ahead left it.
     - bounded, 11
   * - qlock_home_cover
     - as for qlock_home, with requests on lock word 0 alone and no poison
     - Rule 2 with a reader at TAIL (step 5), rule 4 closing a group with a
       reader at TAIL (step 6), a drain grant (step 9), c below zero, a REL(R)
       that lowers the group size and a REL(R) that lowers c while a closure
       is counted and a leader is recorded (step 12).
     - cover, 13
   * - amo_unit
     - cmg_amo_unit, AMOs on sync word 0 with operands sign-extended from 8
       bits
     - Every AMO answers OK with the old value that a serial execution of the
       accepted AMOs gives, computed by a reference written from the
       interface tables, while single-bit errors are injected into any of the
       72 stored bits. Every bypass source and the memory hold the word of the
       serial order.
     - k-induction, 2
   * - amo_unit_cover
     - as for amo_unit
     - Three AMOs on the word two cycles apart, the second and third through
       the encode-stage bypass (step 6). A corrected error taken through a
       bypass (step 4). A memory read that corrects an injected write
       (step 7).
     - cover, 12
   * - barrier_release
     - cmg_barrier (16 barriers), barrier ids 0 and 1 of slice 0 and the
       same ids on slice 1, tiles 0 to 3, member counts 0 to 7, tags zero
     - For one tile and barrier chosen freely at the start, the releases owed
       (counted arrivals, less arrivals that a PURGE withdrew, less OK
       releases that left) always equal the arrival's bit in the bitmap plus
       the OK releases for the pair still queued or waiting at the output, so
       every counted arrival gets exactly one release, and no release leaves
       that is not owed. Each such release goes to the chosen tile. The
       episode queue, its fill level and the release engine keep their
       invariants.
     - k-induction, 6
   * - waiter_answer
     - cmg_waiter (4 entries), sync words 0 and 1 of slice 0, tiles 0 to 3,
       tags 0 to 3
     - For one tile and tag chosen freely at the start, a WAIT is answered or
       withdrawn by a PURGE only while it is owed, never both, and is recorded
       at most once, and only a recorded WAIT is withdrawn.
     - k-induction, 1
   * - waiter_wake_order
     - cmg_waiter, as for waiter_answer
     - A wake-one takes a listed waiter of the written word whose lanes
       overlap the bytes written, and no listed waiter of that word with
       overlapping lanes was recorded before it.
     - k-induction, 2
   * - waiter_cover
     - cmg_waiter, as for waiter_answer
     - A WAIT of the chosen window withdrawn by a PURGE (step 6), answered OK
       after its record (step 8) and answered FULL (step 11). A wake-one that
       leaves another overlapping waiter of its word listed (step 7).
     - cover, 16
   * - range_overlap
     - cmg_range_home (16 entries, held and open limits 8 per domain), local
       domains 0 and 1, tiles 0 and 1 with two windows each, bases 0 to 3,
       sizes 1 to 4
     - No two held entries of different tiles overlap. Entries of one tile
       may overlap, because the interface lets a tile nest a group inside a
       range it holds and entries of one tile never conflict.
     - bounded, 16 cycles
   * - range_group
     - cmg_range_home, as for range_overlap
     - All entries of a window are in one state (collecting, waiting or
       held), so a group is decided, granted and released whole.
     - bounded, 14 cycles
   * - range_order
     - cmg_range_home, as for range_overlap
     - No group is granted while a group of its domain that was decided to
       wait before it still waits and was compatible in the cycle before the
       grant.
     - bounded, 15 cycles
   * - range_cover
     - cmg_range_home, as for range_overlap
     - Cover points of the three range proofs, listed below.
     - cover, 16 cycles

The router is proved in parts, because a bounded whole-router check that
tracked one tagged flit from an input to an output stalled at 7 cycles.
A flit written into a class buffer leaves it once and in order
(noc_fifo_order), only toward the output its route names, and appears
unchanged on that output's link one cycle later (noc_switch), so no flit is
lost, duplicated or reordered within a class between one input and one
output. The arbitration bound of the microarchitecture manual follows from
noc_arbiter. At most two turns of other classes come first, each lasts at
most 5 cycles because the output of that class serves at most 4 other inputs
before it, and the flit's own output then serves at most k - 1 others. Both
whole-router properties run as concurrent SVA on every router of the noc
benches (``cmg_noc_router_props``), with the bound counted in grants of the
head's output as the manual states it.

The barrier_release harness resets the unit in its first cycle, since the
unit has no clearing sweep. A release is attributed to the chosen barrier by
the episode that the release engine sends it from, because the answer flit
does not name the barrier. A tile may arrive again from another window while
its earlier release still waits, so the releases owed to one pair are
limited to the queue depth plus two rather than to one. The tag RAM
drops out of the proof, because no property reads the answer's tag. The
unit's own assertions state the same accounting as concurrent SVA for every
barrier and tile in the barrier bench, so no bind module was added.

The waiter harnesses reset the unit in their first cycle and shrink the table
of ``CmgCfgReduced`` to 4 entries, because both inductions at 8 entries ran
for seven minutes without a result. With 4 entries the table fills, so FULL
answers are part of the proof. The harness assumes that a window sends no
second WAIT while its first is owed, and that the sender offers an operation
only while the waiter shows room, without the slack the interface allows. Both
are legal uses of the interface. The induction invariants state that the WAIT
owed to the chosen window sits in exactly one place (the input queue, the
match stage, a listed or pending entry, the FULL queue, the answer register or
the output queue), the fill levels of the three queues against the room shown,
the flags and links of the entry lists (one head, one tail and one predecessor
per entry, successors in the same list), and the select stage's copy of the
heads of its word. waiter_wake_order adds a record-order matrix kept by the
harness and states that every list runs oldest first and that every valid
fence points at the youngest older entry of the other list.

cmg_waiter_props runs in the waiter and waiter_reduced builds. It follows
every entry from its record to its answer or its withdrawal, checks that an
OK answer leaves only for a window owed one, and checks every wake-one and
wake-all against the record order at 256 and 32 entries.

The amo_unit harness starts in the state that the clearing sweep leaves. Its
requests are AMOs on sync word 0 only, so no WAIT, WAKE_RETURN or PURGE enters
the pipeline, and the injection mask has one bit set. Its induction invariants
state that only such AMOs are in flight, that they are at least two cycles
apart, which bypass select that spacing gives in the check stage, that the
injection registers hold a single-bit mask, and that every stage and the
memory hold the word of the serial order.

cmg_amo_unit_props runs in the amo and amo_reduced builds. It keeps shadow
copies of every sync word and applies each accepted operation to them when it
reaches the execute stage, in the order of acceptance, with the state of an
injected word (correctable or uncorrectable). It checks that every operation
reaches the execute stage once and in order, and that every AMO and WAIT
answer and every operation sent to the waiter equals that serial order.

The AMO and waiter proofs use the bitwuzla solver. On the amo_unit induction
yices took over twice as long and boolector gave no result in four minutes,
and on the waiter_answer induction yices gave none in ninety seconds.

The range-home harness resets the unit in its first cycle and drives it as
the agents of two tiles with two windows each would. A window sends items
only while idle or collecting, at most 8 and all in the domain of its first
item, a BEGIN with its item count or 0 only while collecting, and an END
only while holding. An OK answer makes a pending window holding and FULL
makes it idle. After a PURGE the tile's windows are idle and the tile sends
nothing until purge_done_o, so that no answer from before the PURGE reaches
a new group. Requests are offered only while req_ready_o is high. Registers
without a reset start at zero (``setundef -zero -init``), which removes
about 8,600 free initial bits from the problem. Their random start values
are left to the bench.

The properties read the unit's entry table (state, tile, tag, base and last
of every entry) and nothing else. The age of a waiting group is the cycle in
which its entries change from collecting to waiting, which is its BEGIN
decision, and a group decided in the current cycle is younger than every
waiting group. An item of a waiting group conflicts with an entry of another
tile that overlaps it and is held or belongs to an older waiting group,
unless it lies inside a range that its own tile holds, and a group is
compatible when none of its items conflicts, as the interface specification
defines it. Every entry in use is asserted to have its base below 4 and its
last byte below 8, so that the properties compare the low 4 address bits.

The three range proofs are bounded, because no induction invariants were
written for the pipeline, the group table and the pass sequencer. Each depth
is the largest at which the proof stays under about 4 minutes in make formal
on a loaded machine (126, 92 and 175 seconds for range_overlap, range_group
and range_order), since each further cycle multiplied the solver time by
about three. Reading and mapping the design takes 1 to 2 minutes of that.
Counting the reset cycle as step 0, range_cover reaches a grant of a two-item
group at step 10, an item made to wait because it overlaps a held entry of
another tile at step 10, and a new group granted while an older group that
overlaps held bytes waits at step 12. With the held-entry term removed from
the conflict test in a copy of the unit, range_overlap failed at step 10. By
the pipeline's timing, a grant in a wake pass needs about 20 cycles after the
reset (a grant, a group that waits, then an END or a PURGE), and a capacity
refusal needs at least 9 items, so no grant in a pass and no capacity block
can be reached within the bounds. This is an estimate, not a result of a
cover run. A compatible group waits only after a capacity refusal, and a
waiting group becomes compatible only through a release or a PURGE, so within
its bound range_order can only find a compatible group that was wrongly made
to wait and then passed. A fourth cover point, a younger group waiting behind
an older compatible one, is compiled only with ``BLOCK_COVER`` and is not run
by make formal.

The pass and the capacity block are therefore checked in simulation only.
The bind module ``cmg_range_home_props`` states the three properties as
concurrent SVA on every domain and is compiled into both builds of the range
bench, so every range test checks them. On a copy of the unit whose fit test
ignores the capacity block, its oldest-first assertion failed in
range_random_stall at the reduced preset. The oldest-first property does not
cover the FULL row of the capacity block. When a compatible group is
answered FULL for lack of room, no group is left waiting, so a younger group
granted later in the same pass is not flagged. The bench's model of held and
waiting groups predicts every answer, and that case with it.

The following properties are not proved, or are proved only up to the bounds
above, and are checked in simulation only, in the places named:

* cmg_waiter: every recorded WAIT answered at least once, a liveness
  property that the invariants do not give (waiter bench, top_wait_wake).
* cmg_range_home: the three range properties beyond the bounds above, grants
  in a wake pass and the capacity block (range bench with
  ``cmg_range_home_props``, reference model).

Coverage
========

Every Verilator build of make test carries line coverage and the cover
points below (``--coverage-line --coverage-user``), and every test writes its
own coverage file, ``<build>/coverage/<test>.dat``. ``COVERAGE=0`` builds
without it, as make mutants does for its copies. ``dv/coverage/coverage.vlt``
turns line coverage off under ``dv/``, so only the RTL is counted.

make coverage merges the files with ``verilator_coverage --write`` and reads
the result with ``dv/coverage/report.py``, which prints the line and branch
figures of every file in ``rtl/`` and of the whole, and the hit count of every
cover point. A line is covered when a coverage point whose span holds it was
hit. A branch is an ``if``, ``else``, ``elsif`` or ``case`` arm, and an
``if`` without ``else`` still has an ``else`` arm. Points of the same line
are added over instances, sizes and benches. The targets are 90% of the lines
and 90% of the branches of ``rtl/`` as a whole.

The report fails on any of the following, unless the name given is listed in
``dv/known_issues.lst`` with a reason:

* a test of the lists without its coverage file (the test's name), because a
  failing test stops with ``$fatal`` and writes none,
* a total below its target (``coverage_lines`` or ``coverage_branches``),
* a cover point that was never hit (its name as printed).

A line of the merged file that it cannot parse, a coverage type it does not
know, or a missing tool always fails it. An exclusion is one line of
``dv/coverage/exclusions.tsv``, naming a file, the exact text of the RTL line
and the reason, and an exclusion whose text is no longer found fails the
report. Reachable logic is never excluded.

The cover points are cover properties and covergroups in bind modules under
``dv/coverage/``, bound by ``cmg_cover_bind.sv``. A bind whose module is not
part of a bench is ignored by Verilator, so every build reads the same list
(slang reports such a bind as an error). Each covergroup is sampled by its own
instance, which calls ``sample()`` with the values as arguments. With a
clocking event on the covergroup, Verilator 5.052 makes every instance of a
bind module read the signals of the first instance, so at the top level only
tile 0 and slice 0 were seen.

==================================================  ======================  ==============================
cover point of the plan                             bind module             names
==================================================  ======================  ==============================
NEXT register transitions, FWD before GRANT, NACK   cmg_cover_next          ``cov_next_*``
and GRANT in ABANDONED, poison cleared on release
home action table rows, same-set bypass from each   cmg_cover_qlock_home    ``cov_home_*``
write, REL dropped, poisoned entry evicted and
granted
launch register by window state, status codes read  cmg_cover_window        ``cg_window_launch``,
by a core, SLVERR causes                                                    ``cg_window_status``,
                                                                            ``cov_window_slverr_*``
burst type by narrow size, partial strobes,         cmg_cover_axi           ``cg_axi_write``,
exclusive accesses                                                          ``cg_axi_read``, ``cov_axi_*``
gate entry cancelled by completion, interrupt and   cmg_cover_gate          ``cov_gate_*``
VALID, wake by tile reset, R beat after wake
each recovery step with work in flight              cmg_cover_recovery      ``cov_recovery_*``
credit counter at zero per class, five inputs on    cmg_cover_noc_output    ``cov_noc_*``
one output
error log full and dropping                         cmg_cover_log           ``cov_log_*``
every counter saturated, WAIT_SUM and WAIT_MAX      cmg_cover_csr           ``cov_csr_*_saturated``
included, in slice 0
range nesting, capacity block set and cleared,      cmg_cover_range         ``cov_range_*``
FULL on arrival and in a wake pass, a held group
removed by a PURGE
AMO kind by size by wake mode, ECC bypass           cmg_cover_amo           ``cg_amo_kind``,
                                                                            ``cov_amo_bypass_corrected``
waiter table full                                   cmg_cover_waiter        ``cov_waiter_table_full``
barrier with one member                             cmg_cover_barrier       ``cov_barrier_one_member``
==================================================  ======================  ==============================

A tile reset clears the tile's windows before its recovery sequence reaches
the release step, so no window holds a range group there. The group held by
the reset tile is removed at its home by the PURGE, which
``cov_range_purge_held`` watches.

An access in the first cycle after each reset is not a cover point, because
it is a testbench event that the reset tests listed above make on purpose.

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

Gate-level simulation
=====================

make gate runs the netlists that make synth leaves for cmg_small in Icarus
Verilog, with the ASAP7 RVT cell models and the simulation model of
fakeregfile_128x64, outside CI. There is no SDF, so the runs are zero-delay
and check the netlist's function and its unknown values, not its timing. The
synthesis folder and the output folder are ``GATE_SYNTH`` and ``GATE_OUT``,
and ``GATE_MODE`` selects the run.

========  ====================================================================
mode      run
========  ====================================================================
units     each unit's netlist alone, from X through reset (``unit_reset.py``)
whole     ``tb_gate.sv`` on the top's netlist with every unit's netlist
all       units, then whole (the default)
node      ``tb_gate.sv`` with one tile node and one slice node in gates and
          every other unit at Yosys word level
rtl       ``tb_gate.sv`` on the RTL in Verilator, which has no X and checks
          the bench only
========  ====================================================================

In units mode every input but the reset is held at zero for 16 reset cycles,
and the run fails when a control output is X or Z in the last reset cycle or
in any of the 32 cycles after it. The control outputs are the valids, readies,
credits and done flags, the valid bit of each link and of each event, the AXI
and APB handshake bits, wait_req, wake, irq and the configuration. Data
outputs with unknown bits are listed and do not fail.

In Icarus every flop of tb_gate's design starts at X with rst_ni low, and
the bench requires every control output to be low in reset and known in
every cycle afterwards. It reads the
ID and BUILD registers, waits for INIT_STATUS, and then runs six phases on
objects that all live on slice 0 (node 5): an uncontended acquire by tile 13
and a queued acquire by tile 9, the handoff from tile 13 to tile 9 with tile
9 gated on its WAIT read, three AMOs on one sync word from both tiles, a
two-member barrier, a range group and a wait on address. Tile 9 sits between
tile 13 and node 5 in the same mesh column, so XY routing takes every flit
between tile 13 and the slice through the router of node 9. Expected values
come from the interface specification.

In the range phase tile 9 adds two items of 64 bytes (0x2000 and 0x2100) in
global domain 1 and is granted. Tile 13 then begins a one-item group at 0x2120
that overlaps the second item, must read PENDING after 40 cycles, and blocks on
its WAIT read with its clock stopped. Tile 9 ends its group, and tile 13's WAIT
read must return OK with hold 1 before both tiles end their groups. In the wait
phase tile 9 waits on the 64-bit sync word at 0x10 with ARG0 equal to the
bench's own copy of the word, must read PENDING after 40 cycles and gates on
its WAIT read. Tile 13 then adds 0x0000001000000003 to the word with wake mode
one, its RESULT must equal the bench's copy, and tile 9's WAIT read must return
OK.

The bench counts the AXI beats at tile 9 and the request flits into the slice
in each phase, and fails a phase that has none of either. After the barrier
it checks the messages of the first four phases below, taken at the ports of
tile 9's agent, of the slice and at the south input of node 9's router.

===========================================  ========
messages                                     expected
===========================================  ========
ACQ, STAT, REL, AMO, BARRIER from tile 9     1 each
GRANT into tile 9, sent by tile 13           1
REL_DONE, AMO_RSP, BARRIER_RSP into tile 9   1 each
ACQ into the slice                           2
STAT into the slice                          1
REL into the slice                           1 or 2
AMO into the slice                           3
BARRIER into the slice                       2
ACQ, AMO, BARRIER of tile 13 into node 9     1, 2, 1
===========================================  ========

Tile 13 sends REL only if its release crossed the FWD that names tile 9, so
the REL count is a range. The slice counters read over APB must then show two
acquires, three AMOs and one barrier episode.

The range and wait phases are each checked on their own. Every message type
that a phase moves at tile 9's agent, at the request, forward and response
ports of the slice or at the south input of node 9's router is printed and
compared with the table below, and every type not listed must not move.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - messages
     - range phase
     - wait phase
   * - RANGE_ITEM, RANGE_BEGIN, RANGE_END from tile 9
     - 2, 1, 1
     -
   * - RANGE_RSP into tile 9
     - 1
     -
   * - RANGE_ITEM, RANGE_BEGIN, RANGE_END into the slice
     - 3, 2, 2
     -
   * - RANGE_RSP out of the slice
     - 2
     -
   * - RANGE_ITEM, RANGE_BEGIN, RANGE_END of tile 13 into node 9
     - 1, 1, 1
     -
   * - WAIT from tile 9, WAIT_RSP into tile 9
     -
     - 1, 1
   * - WAIT, AMO into the slice
     -
     - 1, 1
   * - AMO_RSP, WAIT_RSP out of the slice
     -
     - 1, 1
   * - AMO of tile 13 into node 9
     -
     - 1

The WAIT_RSP into tile 9 must carry status OK and the wake-one flag. The slice
counters must then show one blocked range group, one wait and four AMOs. The
netlist flattens each unpacked port array with element 0 in the highest bits,
and the bench and ``cmg_small_flat.sv`` follow that order.

The whole netlist of cmg_small needs about 27 GB in Icarus, so node mode keeps
gates where the test traffic runs. These instances take the netlists of make
synth: the tile agent and the router of node 9, and the router and the five
home units (lock, range, AMO, waiter and barrier) of the slice on node 5. The
top's own netlist holds the glue that synthesis did not black-box, so every
NI, the glue of both slices, the reset synchronizers and the flops of cmg_top
are gates too. Every other unit instance (the remaining 15 tile agents and 14
routers, the home units of the slice on node 10, the register block and the
error log) is the unit's RTL as Yosys elaborates it: read_slang with the
build's preset, proc, flatten and bwmuxmap, written out without techmap and
renamed ``<unit>_rtl``. That form is the RTL elaborated by Yosys, not gates,
and it carries no assertions. ``node_netlist.py`` binds each unit instance,
copies a module that holds both forms, and fails unless each gate instance
holds ASAP7 cells and no word-level one does. It prints the binding with the
cell count per instance. Icarus is stopped at 10 GB and after four hours in
this mode (``GATE_MEMORY_KB`` and ``GATE_SECONDS``). Its compiler runs without
the nodangle pass here, because that pass unlinks every merged clock event of
the word-level units by walking the clock net, so its time grows with the
product of those events and the flops in gates. The pass only deletes unused
nets and merges events, and leaving it out costs memory.

The README lists the result, wall time and memory of each mode that has run.

Make targets
============

============== ===============================================================
target         runs
============== ===============================================================
make test      builds every line of every ``dv/*/builds.lst`` and runs every
               line of every ``dv/*/tests.lst``, failing on any test that fails
               and is not listed in ``dv/known_issues.lst``
make run-tests the tests of make test on the builds that an earlier make
               build left
make coverage  merges the coverage files left by the last make test and
               reports the coverage figures, and runs no test
make model     the Murphi models above, outside CI
make lint      Verilator ``-Wall`` with the waivers of ``rtl/lint.vlt``, and
               slang, on cmg_small and cmg_large
make elab      Yosys reads the whole design of each build and fails on an
               unintended latch, combinational loop, undriven or multiply
               driven net
make formal    the SymbiYosys proofs of the formal section above
============== ===============================================================

The top-level tests fall into four groups: queue locks, recovery and the
Murphi cases (``TOP_QLOCK``), range locks and barriers (``TOP_RANGE``), far
atomics and wait-on-address (``TOP_AMO``), and leases, counters and mixed
traffic (``TOP_MIXED``). A build that defines one of these calls only that
group's tests, and with none defined ``tb_top.sv`` calls every test. make test
builds one testbench per size (``top_small``, ``top_large`` and
``top_reduced``), because a build per group took as long to compile as the
whole testbench, most of the generated C++ being the per-tile design rather
than the tests. make test starts the longest builds first.

make mutants applies each row of ``dv/mutants/mutants.tsv`` to a copy of the
RTL and runs the row's test against it. The rows are deliberate test bugs,
never part of the product. ``dv/mutants/draw.sh`` draws the lines with shuf
from a seed and picks each fault from a fixed list of operators, and
``dv/mutants/draws.sh`` records every draw in order. The first 30 rows were
shared by unit size (``dv/mutants/shares.tsv``), and a unit's rows run in CI from
the landing in which its own tests pass (``dv/mutants/enabled.lst``). A row
counts as killed when its test fails, its cycle watchdog included, and a
build error or a wall-clock time-out is not a kill. A survivor gets a new
test or a proof of equivalence (``dv/mutants/equivalent.tsv`` names the
command that proves it), and at most two are waived in
``dv/mutants/waivers.tsv`` with a reason. Of the first 30 rows, 14 fell in
control logic and 16 in data paths, one short of half, because the draws
asked for 14 control lines in all. The table now holds 47 rows, after three
rows left it, nine were added for shared and exclusive queue locks and
eleven for the CHI port (below).

Where three or more rows run against the same unit testbench, make mutants
builds one copy for them, with each row's line in that copy behind a
runtime switch (``+fault_<id>=1``) that keeps the original logic while it is
off. The switches exist only in the copy. A row whose test ends on the
watchdog runs against the reduced preset's bench of its unit where one
exists, because the same lines run there and the watchdog comes about ten
times sooner (M22 to M24 on the reduced waiter bench, M36 to M39 on the
reduced queue-lock bench). The slice's rows run on plain top_small copies,
whose one-line faults change only two to five of the generated C++ files, so
the compiler cache serves the rest.

make pnr and make synth run for a release.

``.ci/run`` runs the builds of make build in two sets side by side (make
long-builds and make other-builds) with make lint and make elab beside them,
then make run-tests, make formal and make mutants with make coverage beside
the mutants. No test, proof or mutant test shares a core with another timed run,
because their time-outs are wall-clock ones. On four cores or more, a
quarter of them run the proofs beside the tests. Every C++ compile goes
through ccache, with a cache that lives in a temporary folder for one run,
so the Verilator runtime is compiled once for each set of flags and a mutant
copy recompiles only the files that its fault changed. To that end the
mutant copies build with the flags of the test builds, and the builds of
the benches that the mutant table names compile every generated file on its
own (``--output-groups 0`` in their ``builds.lst`` lines). The first mutant
of each testbench runs before the others. The run ends with the CPU time of each step, the wall time, the
core count and the total CPU time.

Reader-writer queue locks
=========================

The model changes, tests, proofs, cover points and planted faults of this
section were written for the RTL of shared and exclusive queue locks, from
the interface specification (the subsections "Shared and exclusive
modes" and "Queue order" of "Queue locks", the new rows of "Where requests meet", the
tile-reset table, the counters ACQ_SHARED and DRAIN_GRANT and the bounds
table at the end of "Targets") and from findings W1 to W4 of the design
review. They run in make test, make formal and make mutants, and the README
gives their results. Where what was built differs from this plan, the
subsection says so. Every release 1.0 queue-lock test keeps running unchanged, because
exclusive-only use must behave as before.

Reference model
---------------

The model takes the mode of an acquire from LOCK_ACQ data[48] and keeps, per
lock:

* the acquires launched and not yet granted, each with its mode, window and
  W beat cycle, and the earliest cycle at which its ACQ can reach the home
  (the W beat plus 2h + 4 cycles, as the interface specification's section
  "Queue order" gives it, which load can only lengthen),
* the queue of accepted acquires as groups, where a group is one writer or a
  run of readers with no writer between them. The holding group is its head,
* the holders with their mode and the poison bit of their grant,
* the poison mark (clear, set or unknown). A writer's release, a tile reset
  of a writer under the poison policy and a possible eviction change it, and
  a reader's release never does.

The order in which the home accepts ACQs cannot be seen at the ports. ACQs of
different tiles cross the mesh with no order between them, a NACK and its
retry are not visible, and an abandoned register of a reset tile stays
queued with no window. The model therefore accepts any
acceptance order that is consistent with the ACQs' times, as it does for
exclusive locks, and places an acquire in the queue only when its place is
certain. One acquire is accepted ahead of another for certain when it was
granted before the other's earliest arrival at the home. A directed test can
also mark a lock's order as certain when it launches the ACQs from tiles at
equal hop counts from the home, at least one cycle apart at zero load, so that
they arrive in launch order. On such a lock the queue is complete, and the
second and third checks below apply to every grant. Elsewhere they apply to
the acquires whose place is certain.

================================  ==============================================
check                             fails when
================================  ==============================================
a writer holds alone              a writer is granted while any window holds the
                                  lock, or a reader is granted while a writer
                                  holds it
one group of readers at a time    a reader is granted while readers hold the
                                  lock and a writer is queued after them and
                                  ahead of it
group order                       a writer is granted while an acquire queued
                                  ahead of it has not released, or a reader
                                  while a writer queued ahead of it has not
exactly one grant per acquire     a window is granted twice, or an acquire is
                                  still pending at the end of the test
poison                            a grant's poison bit differs from a known
                                  mark, including every reader of one group and
                                  the writer behind it
shared bit                        STATUS bit 6 is not 1 in HOLDING after a
                                  shared grant, or not 0 in any other case,
                                  including DONE after LOCK_REL
clear poison on a shared window   LOCK_REL data[0] of a reader changes the mark
wake                              a gated window of either mode is not woken at
                                  its grant
================================  ==============================================

The wake check of the table is not in the model that was built. A gated
window that is not woken at its grant ends its test at the cycle watchdog.

A lock counts as holding a way while a window holds or waits for it in either
mode, and after that until the REL of every release, and the last group's
ACTIVE, can have reached the home by the rule of the interface
specification's section "Queue order". Reader RELs can arrive in any order,
so each REL is taken no earlier than 2hk + 4 cycles after its own LOCK_REL W
beat (hk from that releaser to the home), not after the last one. A NACK is
accepted only while the set of one of the tile's acquires could be full of
such locks, and an eviction is an error while any lock of the set still
holds its way in this sense. An ErrPoisonEvicted record is accepted only for
a lock that could have been idle, with no holder and no waiter in either
mode and every REL and its last ACTIVE at the home by that rule, while its
set could have been full with another lock waiting for a way. With the fault of W1 a
writer would be granted beside a holding reader, which fails the first check.

The counters of each slice are checked as follows. Exact values hold in
directed tests, where the order is certain, and bounds elsewhere.

=============  ================================================================
counter        model
=============  ================================================================
ACQ            every acquire accepted in either mode, once however often it was
               NACKed
ACQ_SHARED     every shared acquire accepted, never above ACQ
ACQ_CONTENDED  at least the writers' acquires that certainly found another
               window holding or waiting, plus the readers' acquires that
               certainly found a writer holding or waiting, at most the
               acquires that were not certainly granted at once. A reader that
               found only readers ahead is left out of the lower bound, and
               the upper bound is dropped for a lock once a tile with a NEXT
               register on it has been reset
DRAIN_GRANT    at least the writers whose ACQ certainly reached the home before
               the last release of the reader group ahead, at most the writer
               grants that follow a reader hold
WAIT_SUM,      a wait range for every grant passed on by a tile and every drain
WAIT_MAX       grant, and a range starting at zero for a grant that may have
               come from the home
=============  ================================================================

Directed tests
--------------

The following tests cover findings W1 to W4 of the design review. Tiles are
named T0, T1 and so on, and L is a lock on slice 0.

.. list-table::
   :header-rows: 1
   :widths: 8 27 65

   * - finding
     - test
     - what it drives and checks
   * - W1
     - top_rw_evict_reader_holds
     - Under the poison policy T0 holds L exclusive, T1 queues shared, T0 is
       reset and T1 is granted poisoned. T2 joins shared and releases, so TAIL
       is empty while T1 holds. Three more locks of L's set are held, T3
       acquires a fifth lock of the set and T4 acquires L exclusive. The fifth
       lock must be NACKed and retried with no ErrPoisonEvicted record while
       T1 holds, and T4 is granted only after T1 releases, with poison 1. Once
       T4 releases without clear, the fifth lock evicts L and the record names
       L.
   * - W2
     - top_rw_active_crossing (large)
     - The leader T63 holds L exclusive 12 hops from slice 0, with a reader
       T10 (1 hop) queued behind it. T1 (1 hop) launches LOCK_ACQ exclusive
       at offsets stepped by one cycle from 30 cycles before the leader's
       LOCK_REL to 30 cycles after. T10 releases as soon as it is granted.
       Every offset whose ACQ reaches the home before the ACTIVE(open) by the
       microarchitecture's budget is held to 6hL + 2h2 + 22 = 96 cycles from
       the leader's LOCK_REL W beat to T1's wake. Every later offset is held
       to the later end of 2(h1 + h2) + 12 from T10's LOCK_REL W beat and
       4h + 12 from T1's own W beat. Each offset is printed.
   * - W3
     - top_rw_poison_late_active
     - Under the poison policy T3 (3 hops) holds L exclusive and T5, at the
       home node, queues shared. AMOs from T1 and T2, which lie on T3's XY
       path to slice 0, fill the request class ahead of T3's ACTIVE, and T3 is
       reset. T5 is granted poisoned and releases, and T6 (1 hop) acquires L
       shared before the ACTIVE arrives. T6 must be granted with poison 1. In
       a second pass T3 holds L poisoned and releases it with clear poison,
       and T6 must be granted with poison 0. The flood and T6's launch are
       stepped until each pass has a home grant into the group before its
       ACTIVE. The ports show the same grant in either order, so the test
       reads the decide stage of slice 0 inside the design, which also
       holds in a build without coverage.
   * - W4
     - top_rw_drain_through_home
     - A group of three readers holds L with the writer T7 queued behind it.
       T7 is granted only after the last reader's LOCK_REL, DRAIN_GRANT rises
       by exactly one and ACQ does not move during that handoff. The
       writer-to-writer, writer-to-reader and reader-to-reader handoffs of the
       same run leave ACQ, ACQ_CONTENDED and DRAIN_GRANT unchanged.

The latency tests below measure each row of the specification's bounds table
at zero load, with every other tile idle, on the small and the large build
(``top_rw_..._large``). Each test prints the tiles, the hop counts, the cycle
count and the limit of every measurement, and fails on any measurement over
its limit. Their figures go in the README once measured, with make test
named as the target that measured them.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - tiles, hops and limit
   * - top_rw_acquire_latency, top_rw_acquire_latency_large
     - Every tile to a lock on every slice in each mode, h from 0 to 4
       (small) and 0 to 12 (large). Then a reader on every other tile joins,
       one at a time, a group that T0 holds, once for a group granted by the
       home and once for a group granted by a writer, 200 cycles after the
       grant so that the ACTIVE has been taken. Limit 4h + 12.
   * - top_rw_handoff_latency, top_rw_handoff_latency_large
     - Writer to writer and writer to first reader on the holder and waiter
       pairs of top_handoff_latency, with (0, 63) and (63, 0) at 14 hops
       added on the large build, limit 2h + 10. Reader to reader on (1, 2),
       (5, 10), (0, 15) and (3, 12) (h' = 1, 2, 6, 6), and on the large build
       also (27, 28), (0, 63) and (7, 56) (h' = 1, 14, 14). Both readers
       queue behind a writer on a third tile, the first reader's ACQ ahead of
       the second's with none between, and are gated, and the writer
       releases 100 cycles after the second reader's launch, so that the FWD
       naming it has arrived. Limit 2h' + 10 from the first reader's wake.
   * - top_rw_drain_latency, top_rw_drain_latency_large
     - Last reader to drain writer, with the group's ACTIVE taken 200 cycles
       before the release and the writer's ACQ ahead of the last reader's
       REL, for groups of one and three readers. Reader and
       writer (h1, h2, limit) are 15 and 0 (4, 2, 24), 5 and 15 (0, 4, 20)
       and 0 and 5 (2, 0, 16) on the small build, and 63 and 56 (12, 7, 50),
       9 and 63 (0, 12, 36) and 0 and 7 (2, 7, 30) on the large build.
   * - top_rw_crossing_latency, top_rw_crossing_latency_large
     - Leader, reader and writer (hL, h2, limit) are 15, 6 and 1 (4, 1, 48)
       and 15, 6 and 12 (4, 3, 52) on the small build, and 63, 10 and 1
       (12, 1, 96) and 63, 10 and 56 (12, 7, 108) on the large build. The
       writer's ACQ is launched so that it is ejected at the home one cycle
       before the ACTIVE(open) by the microarchitecture's budget, and the
       reader releases as soon as it is granted, which meets the release
       times that the specification's bound row requires.

The remaining directed tests run on the small build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it drives and checks
   * - top_rw_group_order
     - With T5 holding L exclusive, tiles at equal distance from the home
       launch R, R, W, R, R, W, R one cycle apart, with the order marked
       certain. The grants must form the groups {R, R}, W, {R, R}, W, {R}.
       A reader whose ACQ arrives while its group holds and no writer is
       queued is granted without any release, and one that arrives after a
       writer has queued waits for that writer. ACQ, ACQ_SHARED,
       ACQ_CONTENDED and DRAIN_GRANT are exact.
   * - top_rw_all_readers
     - T0 holds L exclusive with poison 1 and the other 15 tiles queue
       shared behind it. T0 acquires L shared as soon as its LOCK_REL
       completes, and all 16 windows must read HOLDING with poison 1 and
       shared 1 before any of them releases. After the last release T0
       acquires L exclusive and is granted with poison 1 from the kept entry.
       ACQ_SHARED rises by 16 and DRAIN_GRANT does not move.
   * - top_rw_tile_reset_writer, top_rw_tile_reset_reader
     - Tile reset of a writer in WAITING, BACKOFF, HELD, RELEASING,
       ABANDONED and ACTIVATING, and of a reader in every state but
       ACTIVATING, under both policies. A reader never enters ACTIVATING.
       States that last only a few cycles are reached by stepping the reset
       cycle across them. At every reset the test reads the tile's NEXT
       registers inside the design in the cycle that releases them, and it
       fails unless one of them is in the intended state and mode. The rest
       of the queue is granted exactly once with the poison of the
       tile-reset table, and the reset tile then completes eight LOCK_ACQ
       launches on free locks with OK.
   * - top_rw_nack_both_modes
     - Four locks of one set are held, two by reader groups whose TAIL has
       released. ACQs of a fifth lock in each mode are NACKed and retried
       until a way frees, and a reader joining one of the four locks is never
       NACKed.
   * - top_rw_lease_readers
     - With LEASE_LIMIT at 400, four readers hold L and a writer waits. One
       reader releases after 100 cycles and logs nothing. The lease of each
       of the other three expires 400 to 449 cycles after its own first
       HOLDING read, with one LeaseExpired record naming its tile and
       IRQ_STATUS.lease set, and the writer keeps waiting until they release.
   * - top_rw_first_cycle
     - A shared and an exclusive LOCK_ACQ, on two tiles and two locks,
       presented in the first cycle after rst_ni from random state, must wait
       for the sweep and be granted without a NACK. A reader reset while
       holding presents LOCK_ACQ shared on the same lock in the first cycle
       after its tile reset ends, and it completes once the port opens.
   * - top_rw_launch_checks
     - DUP_LOCK for a second acquire in either mode, a new acquire accepted
       while the tile's register is RELEASING or ACTIVATING, MISUSE for an
       unaligned address in both modes, and LOCK_REL data[0] ignored on a
       shared window.

Each counterexample trace that a planted fault of the message model leaves
under ``dv/tests/cases/murphi/`` (``rw_<switch>_trace.txt``, written by
``make -C dv/murphi msg-fault-<SWITCH>``) has one top-level test, named
``top_murphi_`` followed by the file's name without ``_trace.txt``. The four
traces give top_murphi_rw_evict_busy_entry (the sequence of W1),
top_murphi_rw_reader_rel_no_poison (W3), top_murphi_rw_reader_grants_writer
and top_murphi_rw_early_drain_grant, listed with the release 1.0 cases in the
table of top-level tests. Each test replays the order in which the home takes
the trace's requests, at the ports of the small build with three tiles on the
trace's lock, and checks the property that the trace broke. It also counts the
GRANT messages that reach each of the three tiles, which must equal the
acquires that tile made. make test fails when a trace in that folder has no
test of its name in ``dv/top/tests.lst``. The one exception is
``reference_rule_trace.txt``, from the reference design's release rule, which
top_murphi_release_before_fwd replays.

The ports cannot force every interleaving of a trace, so each test drives the
nearest order and confirms it from the home's decisions, as the queue-lock
cover points of slice 0 see them. In three traces the first writer is reset
while its ACQ waits, which lets the FWD reach it ahead of its grant. At the
ports it is reset while holding, which passes the lock on with the same
messages. In the two poison traces a flood of ADDs from tiles 1 and 2 (and
tile 0 from the fourth pass on) holds back that writer's ACTIVE, and the next
ACQ is launched once the home has taken the abandoned reader's REL. A test
that does not reach the trace's order in six passes fails. The trace of
top_murphi_rw_evict_busy_entry fills a one-entry table, which the test
replaces with a set whose other three ways one tile holds.

Random and fairness tests
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it drives and checks
   * - top_rw_random_small, top_rw_random_small_2, top_rw_random_large
     - Random acquires in both modes from every tile on a few locks, with AXI
       VALID and READY gaps, random clock-controller latencies, gated cores
       and tile resets of random tiles under both policies, each on its own
       fixed seed.
   * - top_rw_random_reduced
     - The same on top_reduced (16 sets of 2 ways), until at least 1,000 ACQs
       have been NACKed and retried, at least 400 of them shared.
   * - top_rw_fairness_small, top_rw_fairness_large
     - All tiles on one lock with a 20-cycle hold and first launches spread
       out as in top_fairness_small. Half of the tiles, chosen by a seeded
       shuffle, acquire shared. Every request must be granted after at most
       tiles - 1 groups (15 and 63), and the worst wait is printed in cycles
       and in groups.

A waiter's groups are counted at the ports as the groups, other than its
own, that are first granted after its LOCK_ACQ W beat and still hold, or are
not yet granted, 2h + 4 cycles after that beat, as the interface
specification's section "Targets" defines them. A group that already held at
the W beat is never counted, so a tile that releases and acquires again
during the waiter's ACQ counts once. A writer's hold is one group, and
readers granted one after another with no writer granted between them are
one group. A waiter over the limit fails the test, and the test prints the
groups it counted with their tiles and grant cycles.

Unit benches
------------

Three kinds of case reach the home only by rare timing at the top level, so
the unit benches drive them directly: the two cases in which one request
pushes two messages, the same-set bypass of the new entry fields, which needs
requests on one set one and two cycles apart, and eviction from a full set in
which a poisoned way is not idle. The queue-lock bench's model of the home
takes rules 1 to 7 and the idle rule of the microarchitecture manual, and the
agent bench's scripted network sends COUNT, ACTIVE_ACK and the new FWD
fields. A new build, qlock_large, runs the queue-lock bench at
``CmgCfgLarge``, so that a group can reach 64 readers, one live register of
every tile, the most that DUP_LOCK allows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it drives and checks
   * - qlock_rw_rules
     - Every home rule directed, on an absent, an idle and a present entry
       where the rule allows it, with each answer's kind, destination, tag,
       poison, handoff bit and status checked, and the 4-cycle answer of
       every rule. The bench checks the status of every answer in every
       qlock test, and a lock answer or PURGE_DONE must carry OK, as the
       messages table gives it.
   * - qlock_rw_two_outputs
     - Rule 2 with a reader at TAIL (GRANT and link-only FWD) and rule 4
       closing a group with a reader at TAIL (FWD and COUNT), back to back with
       exclusive requests, with the forward ready held low until the queue
       has only the reserved slots left. Both messages must leave in order and
       no request may be lost. Exclusive requests must still be accepted one
       per cycle while the NI takes one flit per cycle from each queue.
   * - qlock_rw_same_set
     - Two and three requests on one set, one and two cycles apart, so that
       the mode, c, known_active, drain writer, group size, leader and
       closure count each reach the decide stage through both bypass writes.
   * - qlock_rw_evict_idle
     - A full set in which one poisoned way is kept from being idle by each
       cause alone (c not zero with TAIL empty, known_active, a drain writer,
       a leader). An ACQ of another lock of the set must be NACKed. With two
       idle poisoned ways the lowest is evicted, with its ErrPoisonEvicted
       record.
   * - qlock_large_rw_count_limits
     - On qlock_large, tiles 1 to 62 queue as readers behind a writer on
       tile 0, with their NEXT indices spread over 0 to 7. The writer
       releases, and tile 63 then closes the group with ACQ(W), so that
       COUNT carries 62 and one closure is counted. Every reader releases
       before the ACTIVE(k, W). c must fall to -62 with the group size left
       at 0, and the ACTIVE must bring c back to zero, clear the closure
       count and grant the writer. A second pass lets tile 63 join the group
       as a reader instead. The ACTIVE(open) must be taken with a group size
       of 63, and tile 0 then joins by rule 2, so that c reaches 64. A third
       pass releases all 63 readers before the ACTIVE(open), so that the
       group size falls to 0 with c at 0, and the ACTIVE(open) must then be
       taken and free the entry. A fourth pass queues tiles 1 to 63
       behind the holding writer as reader, writer, reader and so on, so
       that 31 closures are counted at once. Each group is then granted and
       released in turn, and the closure count must fall by one at every
       ACTIVE(k, W). Every message of a tile reaches the home in the order
       the tile sent it, so the leader's tile can neither join nor close
       its own waiting group, and 62 and 63 are the largest group sizes
       that legal traffic brings to the home by COUNT and by ACTIVE(open).
   * - qlock_rw_rejoin_churn
     - One reader joins a waiting group, is granted, releases and rejoins by
       rule 3's third case 1,100 times while the bench holds back the
       leader's ACTIVE(open). The group size must stay at 0 or 1 and c at 0
       throughout. The ACTIVE(open) is then sent with the reader holding and
       again, in a second pass, with the reader released. Both times it must
       be taken and answered with ACTIVE_ACK, and in the second pass the
       entry must become idle at once. In a third pass a writer W1 closes
       the group while the ACTIVE(open) is held back, and a second reader
       opens a new waiting group behind W1. The first reader then releases
       and queues again behind W1. Its REL must take c to -1 and leave the
       new group's size at 1, and its ACQ must raise that size to 2. The
       ACTIVE(open), which must be ignored, and the ACTIVE(k, W1) are then
       sent, and W1 must be granted with the closure count back at 0.
   * - qlock_rw_active_ignored
     - An ACTIVE(open) from a register that is not the leader, first on a
       kept poisoned entry and then while a writer holds alone. It must get
       no answer and leave known_active clear, so a writer's ACQ on the kept
       entry must be granted with poison 1 within 40 cycles, and after the
       lone writer's REL_DONE the entry must be freed and the next writer
       granted within 40 cycles. In legal traffic such an ACTIVE(open)
       follows a closing writer, whose ACTIVE(k, W) then sets known_active
       anyway and would hide the fault.
   * - qlock_rw_random, qlock_large_rw_random, qlock_reduced_rw_random
     - Random requests in both modes from tiles that the bench keeps legal,
       on a few sets, with backpressure on both queues.
   * - agent_core_rw_reader, agent_tile_rw_reader
     - A reader passes its GRANT on its own GRANT, on a FWD while HELD and on
       a FWD while RELEASING, and never on a link-only FWD or a FWD naming a
       writer. Its REL carries has_succ and the poison of its grant.
   * - agent_core_rw_activating, agent_large_rw_activating
     - A writer that grants a reader sends ACTIVE in the next cycle with the
       same poison. ACTIVATING ends on ACTIVE_ACK or on COUNT, and a COUNT
       parked in WAITING, HELD or ABANDONED is sent on as ACTIVE(k, W).
   * - agent_core_rw_reset, agent_tile_rw_reset
     - Tile reset in every register state in both modes, with the ACTIVE
       that follows a writer's grant to a reader sent before the first PURGE,
       and ACTIVATING and RELEASING left to finish.
   * - agent_core_rw_random
     - Random scripted traffic in both modes against the agent model.

Formal proof
------------

The qlock_home proof of make formal is extended to both modes. Its harness
takes the mode as a free field, adds ACTIVE (open, or with k from 0 to 3 and a
drain writer among tiles 0 to 3), and drives requests as legal tiles would
send them, from a shadow of the queue that it keeps itself. It keeps a shadow
count of the readers that the home has granted or taken from ACTIVE and not
seen released, and its own counts of the waiting group's members that have not
released (``shadow_waiting``), of the closures whose ACTIVE(k, W) the decide
stage has not yet taken (``shadow_closures``) and of the size k of the oldest
of them (``shadow_oldest_k``, 0 when no closure is counted). ``rel_shared``
marks a REL(R) in the decide stage. The properties below are added to the
existing ones, as immediate assertions in ``qlock_formal.sv`` and as
concurrent SVA in ``cmg_qlock_home_props``. ``entry_before`` is the lock's
entry as the decide stage sees it, ``entry_after`` the entry it writes and
``way_*`` the fields of each way of the set. The depth is first set to
qlock_home's 6 and is raised only if the induction does not close.

.. code-block:: systemverilog

   // a writer alone
   assert (!(home_grant && !grant_shared) ||
           (entry_after.count == '0 && !entry_after.known_active));

   // readers of one group only
   assert (!(home_grant && grant_shared) ||
           (!entry_before.drain_valid &&
            !(entry_before.tail_valid && !entry_before.tail_shared)));
   assert (!(home_grant && grant_shared) || grant_poison == entry_before.poisoned);
   assert (!(way_valid && way_known_active && !way_drain_valid && way_leader_valid));

   // count and eviction
   assert (!entry_after.known_active || entry_after.count == shadow_count);
   assert (!evict || (!victim.tail_valid && victim.count == '0 && !victim.known_active &&
                      !victim.drain_valid && !victim.leader_valid && victim.closures == '0));

   // waiting group and closures
   assert (entry_after.closures == shadow_closures);
   assert (!entry_after.leader_valid || entry_after.group_size == shadow_waiting);
   assert (!(entry_after.leader_valid && !entry_after.known_active &&
             entry_after.closures == '0) || entry_after.count == '0);
   assert ($signed(entry_after.count) >= -shadow_oldest_k);
   assert (!(rel_shared && !entry_before.known_active && entry_before.closures == '0 &&
             entry_before.leader_valid) ||
           (entry_after.group_size == entry_before.group_size - 1 &&
            entry_after.count == entry_before.count));

   assert property (@(posedge clk_i) disable iff (!rst_ni)
     home_grant && !grant_shared |-> entry_after.count == '0 && !entry_after.known_active);
   assert property (@(posedge clk_i) disable iff (!rst_ni)
     home_grant && grant_shared |-> !entry_before.drain_valid &&
       !(entry_before.tail_valid && !entry_before.tail_shared));

The existing property that a REL never produces a GRANT or a FWD becomes two:
a writer's REL produces neither, and a reader's REL or an ACTIVE produces at
most a GRANT to the recorded drain writer. Two cover runs, described below,
reach rule 2 with a reader at TAIL, rule 4 closing a group with a reader at
TAIL, a drain grant, c below zero, a REL(R) that lowers the group size, an
ACTIVE(open) taken with a group size of 0, two closures counted at once and
a REL(R) that lowers c while a closure is counted and a leader is
recorded.

The harness drives four tiles that follow the NEXT register rules on one lock
word, and free requests on three more words of the set. make formal checks
the qlock_home proof to 11 steps from reset (steps 0 to 10) with the bitwuzla
solver, which took 144 seconds of CPU. It is bounded because k-induction does
not close on this harness. The induction step starts from any state that
meets the assertions, and closing it needs invariants that relate every
tile's state and successor to the requests in its outbox and in the home's
pipeline, to the FWD, COUNT and GRANT messages in the output queues, and to
the entry's TAIL, c, known-active flag, drain writer, leader and closure
count. They must also fix the order of the queue, because a state in which
two tiles each record the other as their successor meets every local rule,
and they must place each writer relative to the closures not yet answered.
These invariants are not part of the harness. The same properties run as
concurrent SVA in every bench that holds the home, and the home's own
assertions check that each room flag of its output queues is set only while
the slots held leave that room.

The cover runs drive lock word 0 alone and without poison, which can hide a
case but cannot fake one. qlock_home_cover reaches its six cases by step 12
in 115 seconds of CPU and is part of make formal. The two deepest cases, an
ACTIVE(open) taken with a group size of 0 (step 13) and two closures counted
at once (step 15), are in ``dv/formal/qlock/qlock_cover_deep.sby``. It
reaches both in 577 seconds of CPU, too long for make formal, and is run by
hand.

New cover points
----------------

Each point below must be hit by make test. They are added to the existing
bind modules.

.. list-table::
   :header-rows: 1
   :widths: 50 24 26

   * - cover point
     - bind module
     - names
   * - every home rule by mode, rule 2 and rule 4 with two outputs in one
       cycle, an ACTIVE(open) ignored, an ACTIVE(open) taken with group size
       0, a REL(R) that lowers the group size, a REL(R) that lowers c while a
       closure is counted, the same with a leader also recorded
       (``cov_home_rw_rel_closed_under_leader``), two closures counted at
       once, c below zero, a home grant into a group not yet known active
       (``cov_home_rw_grant_open_group``), a drain grant, a poisoned entry
       kept after its last reader, a REL(R) that sets the poison flag
     - cmg_cover_qlock_home
     - ``cov_home_rw_*``, ``cg_home_rw_rule``
   * - a non-idle poisoned way kept from eviction for each cause (TAIL empty
       for every cause but a drain writer, which is TAIL or queued ahead of
       it), each new
       field through each bypass write, the input held by a two-slot
       reservation
     - cmg_cover_qlock_home
     - ``cov_home_rw_keep_*``, ``cov_home_rw_bypass_*``
   * - every new NEXT transition, COUNT parked in WAITING, HELD and ABANDONED,
       ACTIVATING ended by ACTIVE_ACK and by COUNT, a reader passing its grant
       in each of its three ways, tile reset in each state by mode and policy
     - cmg_cover_next
     - ``cov_next_rw_*``, ``cg_next_rw_reset``
   * - STATUS read with the shared bit set, LOCK_REL with data[0] on a shared
       window
     - cmg_cover_window
     - ``cov_window_rw_*``
   * - ACQ_SHARED and DRAIN_GRANT saturated
     - cmg_cover_csr
     - ``cov_csr_*_saturated``

Planted faults
--------------

The draws of ``dv/mutants/draws.sh`` with seeds 201 to 203 took their
candidate lines only from the RTL lines changed since release 1.0
(``DRAW_SINCE``), and added rows M31 to M39. No existing row changed. Rows
M14 to M16 left the table, because their lines moved from cmg_qlock_home
into cmg_qlock_decide or were removed when the home was rebuilt.

==========  =======  ====  =====================================================
unit        control  data  test
==========  =======  ====  =====================================================
qlock_home  2        2     qlock_rw_random
tile_agent  2        2     agent_core_rw_random
tile_agent  1        0     agent_core_rw_reset
==========  =======  ====  =====================================================

cmg_recovery did not change, so the control row planned for it was drawn
from the reset handling of the NEXT registers. The changed lines of cmg_csr
are case items and strobe assignments that no operator of the list alters,
so the planned csr row has no line and was not drawn.

CHI far-atomic completer port
=============================

Every slice of both builds contains the port. Its link layer and tracker
are tested as units of their own on the benches and runs below, and the
port as a whole through the CHI pins of ``cmg_top`` (see top-level CHI
tests).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - bench or run
     - what it drives and checks
   * - chi_link (6 tests)
     - cmg_chi_link against a partner written from the link-layer chapters of
       the AMBA CHI Architecture Specification, Issue F.b: activation, credit
       limits, deactivation with credit return in both directions, chi_rst_ni
       in mid-traffic with a flit and an activation request in the first cycle
       after it, and random turnaround, withheld credits and reactivation on
       two seeds. The link's concurrent assertions run in every test.
   * - chi_bfm (9 tests)
     - the testbench's CHI partner model (``dv/bfm/cmg_chi_partner.sv``)
       against a small behavioural subordinate in the bench, with 18 faults
       planted in that subordinate, each of which the partner must report.
       The partner packs its flits from the specification's bit tables
       itself and does not use the RTL's package.
   * - chi_port (11 tests)
     - cmg_chi_port_top (the port with its link) against the partner model
       and a behavioural AMO unit written from the microarchitecture manual,
       with the resets of cmg_top (both synchronized on both edges),
       with expected values from a byte-level model of the CHI rules in
       request order: every supported opcode and size in both endians with
       direct transfers, every refusal, poison and uncorrectable words, data
       in reverse order, a full tracker, the drain after chi_rst_ni, rst_ni
       and chi_rst_ni alone with a flit in the first cycle after each, each
       reset alone between two clock edges with a request in the issue
       register and an answer due (chi_port_rst_edge, chi_port_chi_rst_edge),
       2,000 random requests, and the rates at a turnaround of 4.
   * - amo (5 new tests)
     - amo_store_masked (every single-byte mask, each half, all, none and
       random masks, and a store that changes only unmasked bytes and must
       not wake), amo_endian (every arithmetic operation in both endians at 4
       bytes in both halves and at 8 bytes, with the worked example of review
       row C2), amo_chi_mixed and amo_reduced_chi_mixed (CHI answers leaving
       on their own output while mesh answers are stalled) and amo_chi_ecc,
       against a byte-level model of the CHI operations in the bench.
       amo_run_clear and amo_reduced_run_clear lower run_i (the unit's
       synchronized subsystem reset) in 16 rounds of mixed traffic, at least
       one of them with every stage busy and a CHI answer due, and check that
       no operation is left, every control output stays low and the zeroing
       sweep runs in full before the next request.
   * - chi_model (34 tests)
     - the reference model's CHI operations (``dv/model/cmg_ref_chi.svh``)
       driven by hand-written flit sequences whose expected values come from
       the specification: every opcode, every refusal, poison, both endians,
       two writes to one word in request order, wake by alias, races with a
       tile AMO and both resets. Each ``_wrong`` test plants a wrong answer
       and passes only if the model reports it.
   * - chi_link proof
     - ``dv/formal/chi_link/chi_link.sby`` proves by k-induction (depth 6)
       with a partner harness that credit counts stay within 0 to 15, that
       no flit is taken or sent without a credit, that DEACTIVATE returns
       every credit and STOP holds none, that no flit is lost, changed or
       made up, and the output order of the link handshake.
   * - Murphi model
     - ``dv/murphi/chi_port.m`` (make model) checks the port and its partner
       at message level with 2 or 3 requests, a tile operation, a
       deactivation and both resets, and six planted faults that must fail.
       Their traces are kept in ``dv/tests/cases/murphi/chi/`` and replayed
       at the top level (see top-level CHI tests).

The CHI link layer and port are new units, so the draw with seed 301 took
its candidate lines from every line of cmg_chi_link, cmg_chi_link_rx and
cmg_chi_link_tx and added rows M40 to M42 (two control, one data), each run
against chi_link_random, and the draw with seed 302 took them from every
line of the four port modules and added rows M43 to M46 (two control, two
data), each run against chi_port_random. All seven are killed. The draws
with seeds 401 to 403 took lines changed to put the port into the builds:
M47 in the AMO unit's CHI log codes (amo_chi_ecc), M48 in the port's error
backlog (chi_port_refused), and M49 and M50 in the slice's AMO input
arbiter and CHI operation count, now in ``cmg_slice_amo_arb``. M49 keeps the
port's drain wait from ending, so top_chi_latency fails when its first
request is not done in 400 cycles. M50 gives the AMO unit to the port
whenever both sources wait, and top_chi_chi_rst fails on the arbiter's
assertion that the two sources alternate. All four are killed.

Top-level CHI tests
-------------------

cmg_slice_amo_arb, cmg_chi_port, cmg_chi_port_tracker and cmg_slice carry
simulation checks that every signal crossing between the port's reset domain
and the AMO side (the port's request, ready, answer, idle level, error record
and strobe) changes only at a rising clock edge while the two domains are
not both in reset. The testbenches assert every reset at a falling clock
edge, so an asynchronous clear on either side of the boundary fires them.

The top-level bench has a CHI partner model on the pins of every slice, and
a monitor hands every flit of the four channels to the reference model. From
the second clock edge of a slice's chi_rst_ni low, each control output of
that slice's port (LCRDV, FLITPEND, FLITV, the two link signals and
TXSACTIVE) must be low. The flit payloads are not checked, because they are
not reset. At the end of every test each partner must have recorded
no protocol violation or misuse, and every transaction it started must have
completed.

The directed tests check the port's answers, the sync memory, the error log
and the counters against the reference model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it does
   * - top_chi_opcodes
     - Every atomic at both sizes and endians, with reads and writes of the same words between, every alias on every slice, and requests sent to the wrong slice's port.
   * - top_chi_opcodes_large
     - A shorter sequence of the same on the large build's eight ports.
   * - top_chi_big_endian
     - Big-endian atomics.
   * - top_chi_full_writes
     - Line writes.
   * - top_chi_errors
     - Error completions, with the error-log records of the CHI codes checked in order within each slice and the CHI_OP and CHI_ERR counters read over APB.
   * - top_chi_wake
     - CHI writes that wake tile waiters.
   * - top_chi_reverse
     - Two requests whose data arrives in reverse order, the first request's data held back.

The port's Murphi counterexamples are replayed on slice 0's port. Each
replay drives the situation of one trace through the pins and checks that
the symptom of its planted fault does not appear.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it does
   * - top_murphi_chi_comp_with_dbid
     - A WriteNoSnpPtl and an AtomicStore with their data held back and one TXRSP credit. Each gets DBIDResp alone, never CompDBIDResp, and its Comp only after its data, and the word ends with the value of both in request order.
   * - top_murphi_chi_credit_busy_entry
     - ReadNoSnp requests, every third to alias 3, with TXDAT credits withheld until every tracker entry is taken. No REQ credit is sent while every entry is taken or before the first CompData, the refused reads complete with NDERR and the others return the word.
   * - top_murphi_chi_issue_any_ready
     - Every pair of an older write or atomic, whose data is held, and a younger request to the same word, with back-to-back REQ flits. The younger one completes only after the older one's data, and the values follow request order.
   * - top_murphi_chi_gen_not_checked
     - A ReadNoSnp among tile ADDs on its word, with one chi_rst_ni pulse swept across the read's issue, its time in the AMO unit and its answer in the entry, and a new ReadNoSnp as soon as the link is up. The new read returns a value that counts every ADD finished before it was sent. The generation check cannot be isolated at the pins, because the drain wait already keeps the old answer out.
   * - top_murphi_chi_no_drain_wait
     - As above with two pulses of chi_rst_ni, as in the trace, and with eight, which bring the 3-bit generation back to the old read's value.
   * - top_murphi_chi_no_tx_reactivation
     - The partner deactivates its link in the cycle after a ReadNoSnp's REQ flit, while the port holds no TXRSP or TXDAT credit and still owes a WriteNoSnpPtl's DBIDResp and the read's CompData. The port follows into STOP, raises TXLINKACTIVEREQ again, and both requests complete with the written value.

The traffic tests drive both resets, the rates and the latencies at the pins.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it does
   * - top_chi_rst
     - rst_ni alone in mid-traffic, with CHI requests on both slices and tile AMOs, then a CHI request and a tile access in the first cycle after it ends.
   * - top_chi_chi_rst
     - chi_rst_ni of one slice alone in mid-traffic while tile AMOs and WAITs to that slice complete, then a flit in the first cycle after it ends.
   * - top_chi_throughput
     - The rates at a partner turnaround of 4 cycles on distinct words and on one word, with tiles also driving the slice, and the tile AMO rate with the port idle.
   * - top_chi_latency, top_chi_latency_large
     - The zero-load RXREQ to DBIDResp and data to completion latencies on every slice.
   * - top_chi_stress
     - A full tracker, withheld TX credits, a crowded response injection at the slice and link deactivation with operations outstanding.
   * - top_chi_random_807, top_chi_random_808, top_chi_random_large
     - Random CHI traffic on every slice mixed with tile AMOs and WAITs on the same words.

top_chi_rst_sweep and top_rst_alone_sweep place a reset of slice 0 at a
falling clock edge, one cycle further into the same burst each time. The
burst is five CHI requests on one word (AtomicLoad ADD, AtomicSwap,
AtomicCompare, a 4-byte WriteNoSnpPtl and an AtomicStore ADD with wake-all),
whose data arrives while tile AMOs (ADD, SWAP and CAS, one of them a
wake-all that ends a waiter) on that word and the next reach the same AMO
unit. top_chi_rst_sweep holds chi_rst_ni alone low for four cycles at 30
offsets. After each pulse the link must be acknowledged at most 4 cycles
after the partner asks for it, and the first REQ credit must follow in the
next cycle, or no later than 26 cycles after the last data flit from before
the reset when the drain wait ends later. The 26 cycles are twice the
12-cycle completion bound, because the tiles can take half of the AMO unit,
and two cycles for the port to see the drained level. No response for a
request open at the reset may reach the partner, a tile LOAD and a CHI
ReadNoSnp of each word must fit one serial order in which each of those
requests executed once or not at all, and CHI_OP must lie in the range that
these outcomes allow. top_rst_alone_sweep holds rst_ni alone low for four
cycles at 24 offsets. Every CHI request open at the reset must get exactly
one completion, OK or NDERR as the model allows, the link must stay in RUN,
and the partner must hold its 15 RXDAT credits again once the port is idle.
After the zeroing a word that only the port wrote must read zero through
both paths, and a CHI atomic and a tile AMO on it must return the values of
request order. The reference model lets an entry that could have reached
the issue point before the port or the AMO unit was cleared execute or not,
and no entry behind one still waiting for its data, because entries pass
the issue point in request order.

Every CHI test passes on its build. top_chi_throughput prints each rate
beside the tile AMOs' and fails on a rate below the target. top_chi_stress
reads the AMO unit's answer handshake inside the slice to show the stall
by the mesh, because no port shows it.

Status
======

Every release 1.0 area above has its bench, and the top-level bench runs
every operation on both builds. The README gives the measured figures, the
coverage of the whole suite, the mutant results, and the known issues with
their reasons. The reader-writer model, tests, trace replays, cover points,
proof and planted faults run in make test, make formal and make mutants. The
qlock_home proof is bounded, and two of its cover points are reached only
by a cover run outside make formal, as the subsections say. The CHI port is
in both builds, and its tests are the unit benches and the top-level tests
that its section lists.
