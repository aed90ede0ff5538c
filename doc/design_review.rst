===========================
Camiguin-SYNC design review
===========================

The architecture was reviewed against the customer's requirements before any
design work, by working concrete cases through it step by step: operations
that meet on the same state, full tables and queues, errors and resets in
mid-operation, and the latency and size budgets. Every fault below was shown
with its failing case, and the architecture was then fixed. Rows W1 to W4
come from the same review of the plan for shared and exclusive queue locks,
and rows W5 and W6 from that review of its specification. Rows C1 to C6
come from the review of the plan for the CHI far-atomic completer port.
Faults found in later changes follow in the second table, in the same form.

Test names are those of the test lists of ``dv/``, which the Camiguin-SYNC
verification plan describes. The README gives their results and the known
issues.

Architecture
============

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - Q1
     - A releases lock L from NEXT register n0 with no successor known and
       sends REL. The FWD naming B arrives first, n0 grants B, and A reuses n0
       to wait for L2. A late answer to the old REL that means "hand off on
       FWD" then makes n0 pass L2 on, and L2 has two holders.
     - high
     - The home answers REL only with REL_DONE, when TAIL equals the
       releaser, and drops it otherwise. A releasing register ends on exactly
       one of REL_DONE or FWD, and the home never grants on REL.
     - make model (qlock_msg), top_release_races_forward,
       top_next_reuse_after_rel
   * - Q2
     - The lock-table macros power up with random contents, so some sets
       look full and every ACQ that hashes there is NACKed forever.
     - high
     - A 128-cycle clearing sweep after rst_ni. Queue-lock requests wait at
       the home until it ends, and INIT_STATUS bit 0 reports it.
     - top_random_init, qlock_sweep
   * - Q3
     - Four poisoned locks of one set are released with no waiter and keep
       their entries, so every other lock of that set is NACKed forever.
     - medium
     - A poisoned entry with an empty TAIL is evicted when its set is full,
       and the lost mark is logged (ErrPoisonEvicted).
     - qlock_poison and qlock_reduced_poison (evictions in a full set and
       their error records at the slice), and top_random_locks_reduced, which
       checks every eviction it meets against the model. No top-level test
       forces an eviction.
   * - Q4
     - A tile is reset while a NEXT register's ACQ is NACKed or in backoff.
       The register waits for a GRANT that never comes, and eight such
       registers lock the tile out.
     - medium
     - A NACK in the abandoned state, or a tile reset during backoff, frees
       the register.
     - top_murphi_backoff_reset, top_murphi_nack_to_abandoned (reset during
       a backoff and with a NACK in flight, then eight acquires),
       agent_core_reset_abandoned, make model (qlock_msg)
   * - R1
     - A holds [0x100, 0x1FF], B waits on [0x180, 0x183], and A begins
       [0x180, 0x180] inside its own range. B's older waiting group blocks
       A, and A never ends its outer group.
     - high
     - An item that lies wholly inside one range its own tile holds
       conflicts with nothing.
     - range_r1, top_range_nesting, top_range_byte_in_word (a 1-byte range
       inside a held 4-byte range of the same and of another tile), nesting
       in range_random and top_range_random_overlap
   * - R2
     - B's item is in compare stage 1 and sees A's held range. A's END clears
       it and runs an empty wake pass, then stage 2 marks B waiting with
       nothing left to wake it.
     - high
     - END travels through the compare pipeline in order, and its pass starts
       after every group ahead of it has been decided.
     - range_r2 (END at every distance from an overlapping BEGIN up to the
       group length plus the pipeline depth), top_range_end_race
   * - R3
     - With one free entry, items X, Y and Z of one group arrive. X takes
       the entry, Y is refused and the group dropped, then Z finds room after
       X is freed and is held for a window that software was told had
       failed.
     - high
     - An item without room is discarded, and only BEGIN decides. When its
       count differs from the items collected, the home frees them and
       answers FULL.
     - range_r3, top_range_fill_mid_group (a full domain, with entries
       freed between the items)
   * - R4
     - With 30 of 32 entries held, an older 4-item group is refused for room
       while a younger 2-item group is granted, pass after pass.
     - medium
     - Once an older compatible group is refused for room, every younger
       group is refused for the rest of the pass, and the held count is
       forwarded between decisions.
     - range_r4, top_range_cap_starve
   * - A1
     - An ADD hits a double-bit error and writes nothing. The next ADD on the
       same word takes its result through the bypass and writes it with
       fresh check bits, hiding the error.
     - high
     - The bypass carries the error, so the younger operation also answers
       ECC and writes nothing.
     - amo_ecc_double, amo_ecc_single, top_amo_ecc_bypass (back-to-back
       same-word AMOs after a single-bit and a double-bit injection)
   * - A2
     - T1 waits on X+0 and T2 on X+4, 32 bits each. A 32-bit swap of X+4
       with wake-one wakes T1, and T2 sleeps on.
     - high
     - Waiter entries keep byte lanes, and an AMO wakes only waiters whose
       lanes overlap the bytes it wrote.
     - waiter_half, top_wait_wake (this case on both halves), mixed sizes in
       waiter_mixed and waiter_random
   * - A3
     - An oldest-first select over 256 waiters takes about 7 ns as a
       comparison tree, and an age matrix costs about 99,000 cells.
     - high
     - Arrival order is kept as a list per address and size, so the select
       is a one-hot match plus a choice among at most three heads, in two
       stages.
     - make synth SYNTH_TOP=cmg_small, which times cmg_waiter with positive
       slack at 2,350 ps, waiter_fifo and the wake-one order check of
       waiter_random
   * - G1
     - The controller samples wait_req, a wake-all completes the window,
       wait_req falls, the core takes the read and wake falls, and only then
       does the controller stop the clock and raise wait_ack. The core stays
       gated with wake low.
     - high
     - wake stays high while wait_ack is high, and a tile reset while
       wait_ack is high raises wake.
     - top_gate_entry_race, front_gate_completion (completion in every cycle of
       the entry, controller latencies 0 to 3), assertions in cmg_gate_ctl
   * - G2
     - The core holds RREADY high and is gated. The completion drives
       RVALID, the beat counts as delivered, and wake falls before the clock
       restarts, so the read data is lost.
     - high
     - RVALID of the held read is not raised while wait_ack is high, and
       wake stays high until that read's R handshake.
     - top_gate_entry_race, front_gate_completion (RREADY high while gated, and
       an assertion that no R beat completes while the core clock is stopped)
   * - V1
     - Under a revoke policy, a short lease expires while A is still in its
       critical section, and the lock goes to B with poison while A keeps
       writing the protected data.
     - high
     - Lease expiry only logs and raises interrupts. Locks are taken back
       only from a tile in reset.
     - top_lease_qlock, top_lease_range (A still holds and B still waits
       after expiry), agent_core_lease
   * - B1
     - A forward buffer of 2 flits against a 4-cycle credit loop sends at
       most half a flit per cycle, and a home stalled on a full forward
       output drops its whole request stream to that rate.
     - medium
     - Every buffer is at least as deep as the credit round trip, and a
       buffer holds only its own class's fields.
     - noc_small_stream, top_amo_throughput, amo_throughput
   * - B2
     - The range home is about 83,000 cells, beyond what the layout machine
       routes, and the estimate for the small build fell far below its real
       size.
     - medium
     - The range home is hardened at 2 domains, and the estimates are
       corrected.
     - syn/run_synth.sh cmg_range_home at both presets, which puts the range
       home at about three times the estimate at 4 domains. The reduced
       preset builds 2 domain banks of 16 entries, where the named domains
       of a slice share banks, and range_alias checks the sharing. make pnr
       PNR_UNIT=cmg_range_home lays it out, and it meets every check.
   * - W1
     - T0 holds lock L as a writer under the poison policy and T1 queues as
       a reader. T0 is reset and passes a poisoned grant, T2 joins the active
       group and releases as TAIL, which leaves TAIL empty while T1 still
       holds. A fifth lock of the full set evicts L, a writer then takes a
       fresh entry and holds L beside T1, and T1's later REL drives the new
       count to -1.
     - high
     - An entry is idle only with TAIL empty, c = 0, no drain writer and no
       group waiting for its ACTIVE, and only an idle entry is evicted or
       freed.
     - make model (qlock_msg, qlock_msg_4tile, the planted fault
       EVICT_BUSY_ENTRY, which must fail, and the pipeline fault
       EVICT_EMPTY_TAIL), top_rw_evict_reader_holds, qlock_rw_evict_idle
   * - W2
     - On the large mesh a leader 12 hops from the home grants a reader, and
       a writer one hop from the home closes the group before the leader's
       ACTIVE(open) arrives. The group size then returns only by COUNT and
       ACTIVE(k, W), and the writer wakes after 96 cycles against the 56 of
       the last-reader bound.
     - medium
     - The last-reader bound counts from the later of the last release and
       the group's ACTIVE reaching the home, and a bound of 6hL + 2h2 + 22
       covers the crossing.
     - top_rw_crossing_latency, top_rw_crossing_latency_large,
       top_rw_active_crossing
   * - W3
     - T0 is reset while holding as a writer and passes a poisoned grant to
       T1 with an ACTIVE(open) that is delayed. T1 releases, TAIL empties,
       and T2's shared ACQ is granted by the home with the entry's clear
       flag before the ACTIVE sets it. The mirror case gives a false poison
       after a clear.
     - medium
     - A reader's REL carries the poison flag of its grant, and the home
       sets the entry's flag from it while the group is not known active.
     - make model (qlock_msg, and the planted fault READER_REL_NO_POISON,
       which must fail), top_rw_poison_late_active
   * - W4
     - The last release of a reader group must reach the home, which alone
       counts the group, before the writer behind it is granted, so that
       handoff cannot be one direct message within 2h + 10.
     - medium
     - No protocol change. The specification states this as the one handoff
       through the home, with its own bound, and keeps 2h + 10 for every
       handoff from a writer and between readers.
     - make model (the planted fault READER_GRANTS_WRITER, which must fail),
       top_rw_drain_through_home, top_rw_acquire_latency,
       top_rw_handoff_latency, top_rw_drain_latency and
       top_rw_crossing_latency on both builds
   * - W5
     - A writer grants a reader group and its ACTIVE(open) to the home is
       held back by traffic. A member releases and joins again, again and
       again, each join adding one to the waiting group's size and each
       release taking one from c, until the 10-bit size wraps to 0. The late
       ACTIVE(open) is then ignored, the writer waits in ACTIVATING forever
       and the lock hangs. Taking the release from the size whenever a
       waiting group is recorded instead fails another way: a release of an
       older group that is closed by COUNT and still waits for its ACTIVE(k,
       W) lowers the size of a newer group, and the drain writer is never
       granted.
     - medium
     - The entry counts the closed groups whose ACTIVE(k, W) has not
       arrived. A reader's release lowers the waiting group's size only
       while no such group is counted and the group is not known active,
       and lowers c otherwise. The leader gets its own valid bit, so a
       group of size 0 still takes its late ACTIVE(open).
     - make model (qlock_msg and qlock_msg_4tile with the invariants on the
       group size and the closure count, the pipeline faults
       NO_BYPASS_CLOSURES and NO_BYPASS_LEADER_VALID), qlock_rw_rejoin_churn,
       qlock_large_rw_count_limits
   * - W6
     - The fairness bound counted at the ports the groups that hold between
       a waiter's W beat and its grant. A tile at the home node that
       releases and acquires again reaches the home ahead of a far waiter
       whose W beat came first, so on correct hardware the count can exceed
       tiles - 1.
     - low
     - The interface specification counts only groups first granted after
       the waiter's W beat that still hold, or are not yet granted, 2h + 4
       cycles after it. The limit stays tiles - 1.
     - top_rw_fairness_small, top_rw_fairness_large
   * - C1
     - The CHI port's wake alias sat in address bits [15:14], inside the
       slice field [16:14]. A wake-one AtomicStore ADD for word w of slice 0
       is routed to slice 1, whose port adds to its own word w, and slices 3
       and 7 answer every request with an error.
     - high
     - The alias is bits [18:17], above the slice field, and the system map
       routes on [16:14] only. Alias 3 and another slice's address are
       refused with NDERR and touch nothing.
     - top_chi_opcodes, top_chi_opcodes_large
   * - C2
     - Byte-swapping only the operand of a big-endian atomic in the port
       corrupts the word: memory bytes 00 00 00 FF plus operand bytes 00 00
       00 01 give 01 00 00 FF instead of 00 00 01 00, and min and max go
       wrong the same way.
     - high
     - The Endian bit travels to the AMO unit, whose execute stage reverses
       the old value and the operand within the size for ADD and the four
       min and max operations, and the new value before encode.
     - amo_chi_mixed and amo_reduced_chi_mixed against the AMO bench's byte
       model, and top_chi_big_endian
   * - C3
     - With the port on rst_ni, a subsystem reset drops RXLINKACTIVEACK
       while the partner still requests, zeroes credit counts the partner
       holds, and loses an outstanding CompData.
     - high
     - The link layer and tracker are reset by chi_rst_ni. rst_ni alone
       withholds REQ credits and completes every outstanding entry with its
       full structure. Answers from before either reset are dropped by a
       generation, and after chi_rst_ni no REQ credit is given until the AMO
       unit holds no CHI operation from before it.
     - make model (chi_port and chi_port_reuse, and the planted faults
       GEN_NOT_CHECKED and NO_DRAIN_WAIT, which must fail), chi_link_reset
       and the chi_link proof for the link layer alone, chi_port_rst and
       chi_port_chi_rst on the port's bench, and top_chi_rst,
       top_chi_chi_rst and the replays top_murphi_chi_gen_not_checked and
       top_murphi_chi_no_drain_wait
   * - C4
     - Sixteen tracker entries hold about 0.67 operations per cycle at a
       partner turnaround of 4 cycles, and sixteen REQ credits break the
       CHI limit of 15.
     - medium
     - 32 entries, and at most 15 REQ credits outstanding.
     - The chi_link proof and its concurrent assertions for the credit
       limit, chi_port_throughput, and top_chi_throughput (1.000, 0.524 and
       0.500 operations per cycle at a turnaround of 4 cycles, with the
       credit-count assertion on)
   * - C5
     - Combining DBIDResp and Comp as CompDBIDResp would let a requester see
       a write complete before its data reaches the AMO unit, so a tile
       could read the old value afterwards.
     - medium
     - Completion only after execution, so writes take two TXRSP flits and
       run at one per two cycles.
     - make model (the planted fault COMP_WITH_DBID, which must fail),
       top_murphi_chi_comp_with_dbid, chi_port_throughput, and
       top_chi_throughput
   * - C6
     - WriteNoSnpFull always carries a whole 64-byte line in two data
       flits, so it cannot be a one-word write.
     - low
     - It is refused with NDERR, and every data flit of a refused request
       is still accepted and dropped.
     - chi_port_refused on the port's bench, and top_chi_full_writes

Later changes
=============

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - case
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - The controller stops the core clock before raising wait_ack, so the
       wake-up read beat that arrives in between is lost.
     - high
     - The controller raises wait_ack first and stops the clock at least one
       cycle later, only if wait_req is still high. RVALID, once raised,
       stays high until its handshake.
     - front_gate_completion, top_gate_entry_race
   * - 2
     - The tile requests the gate while another AXI transfer of the core is
       open, so a command is repeated or a response lost across the stop.
     - high
     - wait_req rises only when no other transfer is open and falls if a
       VALID appears before wait_ack. While wait_ack is high every READY and
       new B or R VALID is low, and a VALID seen then raises wake.
     - top_axi_other_transfer_open, front_gate_completion
   * - 3
     - An asynchronous tile reset hits the NEXT registers and network logic
       that must keep running, and corrupts them.
     - high
     - tile_rst_ni is synchronized on both edges and used as a synchronous
       clear of the front end, windows and gate outputs. Only rst_ni is an
       asynchronous reset.
     - top_tile_reset_holding, top_tile_reset_queued, top_rst_mid_traffic
   * - 4
     - An enabled interrupt restarts a gated core, but the core is still
       stuck on its held WAIT read and never reaches the handler.
     - high
     - On an enabled interrupt the held read returns STATUS with code
       PENDING and the operation stays in place. Software reads WAIT again
       after the handler.
     - top_interrupt_while_gated
   * - 5
     - A tile that holds entries in a domain begins a nested group when the
       held entries are full. The group waits for room that only the tile's
       own release can make, and the tile deadlocks.
     - high
     - When lack of room alone blocks a group whose tile already holds
       entries in that domain, the group is answered FULL instead of
       waiting, on arrival and in every wake pass.
     - range_case5, top_range_full_holder (FULL on arrival and when a wake
       pass reaches the group)
   * - 6
     - A large group waits for room, and small groups that arrive between
       wake passes keep taking the freed entries, so the large group
       starves.
     - medium
     - The capacity refusal stays in force between passes. While an older
       compatible group lacks room, every newly begun group waits behind it,
       and one from a tile that already holds entries there is answered
       FULL.
     - range_case6, top_range_block_between_passes, top_range_cap_starve
   * - 7
     - Tile A holds [0x100, +4), B waits on [0x100, +8), and C waits on
       [0x104, +4) only behind B's older group. B is reset, and its PURGE
       removes the waiting group but starts no wake pass, so C stays gated
       until some later RANGE_END in the domain while nothing blocks it.
     - medium
     - A PURGE marks a wake pass in every domain where it removed a held or
       a waiting entry, started once every group begun ahead of it has been
       decided. The interface specification bounds the time from a
       RANGE_END or PURGE to the grant it allows.
     - range_purge_wake, range_purge_wake_2, range_wake_latency,
       top_range_purge_unblock, top_range_purge_two_domains
   * - 8
     - The W beat of a launch is decoded into its window and command in the
       same cycle as the NEXT-register checks, a 66-level path that misses
       2,350 ps by 608 ps when the tile agent keeps its hierarchy, and meets
       it by 1 ps only when flattened.
     - medium
     - The window is decoded one-hot from the beat address, the write path
       holds a head register and a spare with no read multiplexer, a launch
       stalls only on queue room, and the NEXT registers export their
       summaries from flops. The acquire still takes 4h + 12 cycles.
     - make synth SYNTH_TOP=cmg_tile_agent (+294.7 ps), syn/run_synth.sh
       cmg_tile_agent (+241.1 ps), top_acquire_latency
   * - 9
     - Every barrier keeps an 8-bit tag per tile in flops, and each of the
       four episode-queue entries copies them: 32,768 tag flops per slice of
       the large build for data written once per arrival and read once per
       release.
     - medium
     - The tags are kept in a tag RAM behind cmg_ram_1r1w, one row per
       barrier and sense. The last arrival's tag travels with its episode,
       so an m = 1 arrival is still answered in 3 cycles, and an arrival
       whose row still owes releases waits in the decide stage.
     - barrier_tag_rows, barrier_tag_rows_large, barrier_single,
       syn/run_synth.sh cmg_barrier (68,094 cells before, 20,416 after, small
       build)
   * - 10
     - The router is laid out as its input and output halves, and the SDC
       gives the ports between them 20% of the period instead of 40%,
       because the input half missed setup by 82.2 ps. That eases the path
       from an output's credit flags through an input's pick into the
       output's switch, which exists only inside one router, so neither
       half's layout says whether the router closes.
     - medium
     - The router is laid out whole from the same config and SDC, and the
       sibling-half budget is removed from the SDC.
     - make pnr PNR_UNIT=cmg_noc_router, which meets every check
   * - 11
     - ``make synth`` times every unit alone against 40% port budgets, so a
       path from a flop or RAM in one unit to a flop in another (the tag of
       a barrier answer, read from the tag RAM and passed through the
       slice's combinational merge to the NI) is never timed whole.
     - medium
     - ``make sta`` links the netlists of a ``make synth`` run and times the
       paths that cross unit ports whole. In cmg_small the worst such path
       has +583.9 ps between registers, and every path out of cmg_barrier at
       least +868.6 ps, so no RTL change was needed.
     - make sta SYNTH_TOP=cmg_small, and STA_NODES="4 5" for a tile node
       and a slice node
   * - 12
     - The dispatch queues and event register of cmg_slice sit outside every
       home unit and were neither synthesized alone nor laid out, so some
       cells of the small build are in no layout.
     - low
     - They are moved into cmg_slice_dispatch and cmg_slice_events, which
       are laid out, and cmg_slice holds only instances. The 492 cells of
       cmg_top outside every unit are listed in the README.
     - make pnr PNR_UNIT="cmg_slice_dispatch cmg_slice_events", the qlock
       bench, top_acquire_latency, top_barrier_all. The CHI port's AMO input
       arbiter and operation count, added later, sit in cmg_slice_amo_arb
       for the same reason, laid out by make pnr
       PNR_UNIT=cmg_slice_amo_arb
   * - 13
     - The gate-level bench had run only on the RTL. Run on a netlist, it
       drove tile 15 - t where it meant tile t, because the netlist flattens
       each unpacked port array with element 0 in the highest bits.
     - medium
     - The bench and its RTL wrapper follow the netlist's order, and a
       ``node`` mode runs the bench with one tile node and one slice node in
       gates, choosing tiles and addresses so that every phase passes both
       and counting their messages.
     - make gate GATE_MODE=node, make gate GATE_MODE=rtl
   * - 14
     - cmg_range_home holds about 870 lines of logic before its assertions,
       past the 600-line limit of the house style.
     - low
     - It is split by stage into cmg_range_front, cmg_range_compare,
       cmg_range_entries and cmg_range_count, each with its own assertions,
       with the shared types in cmg_range_pkg and no change of logic or
       cycle counts. cmg_range_home keeps the instances.
     - every range bench test, range_overlap, range_group, range_order,
       range_cover, M28, M30
   * - 15
     - In the layout of cmg_agent_next the late release index from the
       window decode selects a NEXT register whose lock word is then hashed
       to its home slice, a path straight through the unit that misses the
       20% left by the port budgets by 41.3 ps.
     - medium
     - The home and successor nodes of every register are found before the
       select, so only the selected result waits for the index.
     - make pnr PNR_UNIT=cmg_agent_next, syn/run_synth.sh cmg_agent_next
       (+0.03 ps before, +109.1 ps after), every agent bench test,
       top_acquire_latency, top_handoff_latency
   * - 16
     - ``.ci/run`` used 184 minutes of CPU, so a machine with 2 cores would
       need at least 92 minutes of the 120-minute limit.
     - medium
     - The network's zero-load sweep packs pairs with disjoint XY paths into
       rounds, mutant copies reuse unchanged C++ through a compiler cache,
       and every timed run gets a core of its own. The run prints its CPU
       time by step. The mutant copies share the compiler cache with the
       test builds, and the simulation C++ compiles without exceptions. It
       still takes 152 minutes of CPU after the second attempt, more than
       the 150 that would leave 2 cores a margin, and the README lists the
       miss.
     - .ci/run
   * - 17
     - The window result registers had no reset, so RESULT read whatever the
       flops held after rst_ni until the window's first AMO answer, while
       every other register reads its reset value.
     - low
     - The result registers are reset to zero by rst_ni. A tile reset leaves
       them as they are, and RESULT is then unspecified until the next AMO
       answer, as before.
     - agent_core_arg_reset, agent_tile_arg_reset (RESULT of every window
       read after rst_ni from a random power-up state)
   * - 18
     - The launch path from the register write to the launch request passes
       straight through cmg_agent_window, so a layout of the window alone
       gives it the 20% of the period that the port budgets leave, and it
       misses setup by 582.2 ps after global route.
     - medium
     - The tile agent is laid out whole, with the wires between its
       submodules, so the path is timed as the tile agent sees it. No RTL
       change was needed, and the acquire still measures exactly 4h + 12. A
       register on the path would have added a cycle to it.
     - make pnr PNR_UNIT=cmg_tile_agent (50,300 cells, +110.5 ps setup and
       +4.1 ps hold at the slow corner, 0 DRC, 0 unrouted), make synth
       SYNTH_TOP=cmg_small, top_acquire_latency
   * - 19
     - The detailed route of cmg_range_home at CmgCfgReduced needs about
       12 GB. It could not finish beside another detailed route on the
       24 GB layout machine, and earlier runs were stopped for memory or
       waited for it.
     - medium
     - syn/orfs/run_pnr.sh takes a lock file (PNR_ROUTE_LOCK) for the
       detailed route and the steps after it, so that layouts started side
       by side route one at a time. The range home then routed to the end
       with no RTL change.
     - make pnr PNR_UNIT=cmg_range_home (36,161 cells, +353.4 ps setup and
       +20.1 ps hold at the slow corner, 0 DRC, 0 unrouted)
   * - 20
     - chi_rst_ni or rst_ni asserted alone between two clock edges clears its
       own domain's flops at once, and those flops reach the other domain's
       flops in the same cycle (the tracker's issue register into the AMO
       unit's input stage and the arbiter, the AMO unit's ready and answer
       into the tracker). Each receiving flop takes the old or the new
       value: a tile AMO is lost or runs twice, a CHI request is mixed with
       a tile AMO, the tracker pops a request it never issues, or the CHI
       count never returns to zero and the port sends no REQ credit again.
       Zero-delay simulation cannot show it, and no timing run covers it.
     - high
     - Both resets are synchronized on both edges per slice. The port, the
       AMO unit and its input arbiter are cleared synchronously by those
       levels and reset asynchronously only while both domains are in
       reset, the port's control pins are gated by chi_rst_ni so they still
       fall at once, and the port's ready is a flop of the arbiter (a skid
       register) instead of logic on the mesh side's state.
     - Simulation checks at the end of cmg_slice_amo_arb, cmg_chi_port,
       cmg_chi_port_tracker and cmg_slice that every signal from the other
       domain changes only at a clock edge, which fire on the earlier RTL in
       chi_port_rst_edge and chi_port_chi_rst_edge. Those two tests,
       amo_run_clear, top_chi_rst_sweep and top_rst_alone_sweep, and the
       layouts of the three units (make pnr)
