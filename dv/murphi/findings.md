# Murphi models

Two rumur (Murphi) models check the queue-lock protocol ahead of its RTL, and a third checks the CHI completer port (section CHI completer port model below). The message model runs the whole protocol, with reader-writer queue locks, between tiles and one home with network ordering only as strong as the network promises. The home pipeline model runs the lock table cycle by cycle and compares it with a serial execution of the same requests.

| target | what it runs | passes when |
|---|---|---|
| `make -C dv/murphi` (all) | the message model in three configurations, the pipeline model and the CHI port model in three configurations, with the project's rules | each run ends with "No error found" inside 300 s and every cover point is hit |
| `make -C dv/murphi reference` | message model with the reference design's release rule | rumur reports a protocol violation, whose trace is written to `dv/tests/cases/murphi/reference_rule_trace.txt` |
| `make -C dv/murphi faults` | pipeline model with one fault switch set at a time | each run fails on the serial comparison |
| `make -C dv/murphi msg-faults` | message model with one reader-writer fault switch set at a time | each run fails on the check named for its switch, and its trace is written to `dv/tests/cases/murphi/` |
| `make -C dv/murphi chi` | the CHI port model in its three configurations | as for all, under a 2 GB address space limit |
| `make -C dv/murphi chi-faults` | CHI port model with one fault switch set at a time | each run fails on the check named for its switch, and its trace is written to `dv/tests/cases/murphi/chi/` |
| `make -C dv/murphi clean` | removes `build/murphi` | |

The generated C is compiled with `cc -O2 -mcx16` and the checker runs on 2 threads with deadlock detection in the stuck mode. Each checker runs under a 3 GB address space limit, because rumur sizes its state table only by growing it. A missing tool, a compile error, a time-out, a run out of memory or a run that finds no error where one is expected fails the target.

## Results

Measured with `make -C dv/murphi all reference` and then `make -C dv/murphi -j2 faults msg-faults` on the shared build machine, while other jobs kept its load between 3 and 9 on 8 cores. The first command took 14 min 56 s and the second 12 min 17 s, each generating and compiling every verifier it runs. Generating and compiling one verifier takes 1 to 2 min under that load.

| target | model | states | rules fired | check time |
|---|---|---|---|---|
| `qlock_msg` | reader-writer, 3 tiles, 2 locks | 385,051 | 1,768,623 | 114 s |
| `qlock_msg_4tile` | reader-writer, 4 tiles, 1 lock | 243,405 | 1,408,236 | 121 s |
| `qlock_msg_excl` | exclusive only, release 1.0 bounds | 558,173 | 2,696,374 | 149 s |
| `qlock_home_pipe` | home pipeline | 945,655 | 5,141,414 | 116 s |
| `reference` | message model, reference rule | fails after 7 steps | | 2 s |
| `faults` | home pipeline, each of 13 switches | fails within 10 cycles | | under 15 s each |
| `msg-fault-EVICT_BUSY_ENTRY` | message model | fails after 12 steps | | 40 s |
| `msg-fault-READER_REL_NO_POISON` | message model | fails after 13 steps | | 51 s |
| `msg-fault-READER_GRANTS_WRITER` | message model | fails after 11 steps | | 27 s |
| `msg-fault-EARLY_DRAIN_GRANT` | message model | fails after 6 steps | | 1 s |

State counts are the same in every run. Check times depend on the load of the machine, and the final liveness pass takes 40 to 60 percent of each message-model check. Release 1.0's model explored 558,231 states at the same bounds as `qlock_msg_excl`. The difference comes from the heuristic symmetry reduction, which does not always find one canonical form. With exhaustive symmetry reduction and the liveness property removed, development runs of release 1.0's model and of the exclusive-only configuration explored the same number of states and fired the same number of rules.

## Message model (qlock_msg.m)

### Scope

The model is one file. The make targets build three configurations from it, changing only the constants and dropping the cover points that a configuration cannot reach.

| target | tiles | NEXT registers per tile | locks | acquire modes | acquires | tile resets |
|---|---|---|---|---|---|---|
| `qlock_msg` | 3 | 2 | 2 | reader and writer | 3 | 2 |
| `qlock_msg_4tile` | 4 | 1 | 1 | reader and writer | 4 | 2 |
| `qlock_msg_excl` | 3 | 2 | 2 | writer only | 4 | 2 |

The exclusive-only configuration runs release 1.0's traffic at release 1.0's bounds through the reader-writer rules. The 4-tile configuration has no NACK, backoff or eviction, because its one lock always finds its entry or a free way.

| item | modelled as |
|---|---|
| tiles | symmetric (scalarset) |
| locks | in the one set of a one-way table, so with 2 locks the second is NACKed while the first has an entry that is not idle |
| home | one, serial, with release 1.0's rules for a writer's ACQ and REL and rules 1 to 7 with the idle-entry rule of the Camiguin-SYNC architecture, section Reader-writer queue locks, and with the closure count and leader valid bit of reader-writer decision 24 |
| network | one FIFO per (class, source, destination): request tile to home (ACQ, REL, ACTIVE), forward home to tile (FWD, COUNT), response home to tile (GRANT, REL_DONE, NACK, ACTIVE_ACK) and tile to tile (GRANT). Any interleaving across classes and pairs is allowed |
| software | LOCK_ACQ in either mode into any FREE register with the DUP_LOCK refusal in any mode, LOCK_REL while HELD, and for a writer also with clear-poison |
| NACK backoff | a BACKOFF register may resend its ACQ at any later step |
| tile reset | any tile at any step, applying the recovery sequence to every register in every state of both modes. Readers release without poison, and writers poison under the poison policy |
| recovery policy | release or poison, chosen at the start, both explored |

Two NEXT registers per tile reach every case the protocol separates at one tile: a register reused while its REL is in flight, a RELEASING or ACTIVATING register and a WAITING register on the same lock, and two locks at once. A tile with three busy registers is not reached.

Messages carry the lock as a check field (the hardware sends it only in ACQ, REL and ACTIVE). Idle register fields, idle entry fields and consumed message slots are undefined to keep the state count down. A reader keeps its successor's tile and index only while it owes that successor a GRANT.

### Properties

| property | form |
|---|---|
| mutual exclusion | invariant: a HELD writer is the only HELD register of its lock, in either mode |
| readers of one group hold together | invariant: in acceptance order, no writer that has not released lies between two HELD readers of one lock |
| group FIFO order | the model records every accepted ACQ per lock, in acceptance order, until its register releases. A GRANT taken by a writer must name the oldest record, and a GRANT taken by a reader may have only reader records ahead of it |
| exactly one token per lock | invariant: the exclusive token of each lock is in exactly one place. It is held by a HELD writer, a RELEASING writer whose REL has not been accepted or a GRANT to a writer in flight, by a reader group (known active at the home, announced by an ACTIVE(k, W) in flight or by an ACTIVE(open) in flight that will be answered, or owed by a COUNT in flight to an ACTIVATING register), or by an absent or idle entry |
| reader count | invariant: while the group is known active, c equals the readers of the group that have not released plus the reader RELs in flight. While no group is known active c is 0 or negative, and with no entry or an idle one no such reader exists |
| waiting group size | invariant: while a leader is recorded, the group size equals the readers behind the last writer in acceptance order that have not released. With known-active clear and no closure counted it also includes the reader RELs in flight, which all come from the waiting group, and c is 0 |
| group size bound | invariant: the group size is smaller than the number of NEXT registers that are busy on the lock or have a reader REL for it in flight (the leader is one of them). A register reused for the lock sends its ACQ behind its own REL, so the size never exceeds tiles times NEXT registers |
| closure count | invariant: the closure count equals the COUNTs of the lock in flight or parked plus its ACTIVE(k, W) in flight |
| poison mark | a per-lock mark is set by a poison-policy recovery release of a writer, cleared by a clear-poison release and by eviction. Every GRANT taken, in either mode, must carry the mark, and an idle kept entry must hold it |
| TAIL, leader and drain writer | invariants: a valid TAIL names a busy register of its lock in the TAIL's mode, a recorded leader names a busy writer of its lock, and a drain writer names a writer of its lock that is still WAITING or ABANDONED |
| unexpected messages | every message a register state does not accept stops the run, as do a second FWD or COUNT to one register, an ACTIVE(k, W) while a group is known active or with no closure counted, a reader's REL that would take the group size below 0, a reader's REL for an absent lock, an ACQ that finds an entry in no state the rules name, and a channel overflow (4 requests per tile, 3 forwards per tile, 2 responses per channel). No channel bound was exceeded |
| deadlock freedom | stuck-mode deadlock detection, with one idle rule enabled only when every register is FREE and every channel is empty |
| progress | liveness: from every reachable state a state with all registers FREE and all channels empty can be reached, and in such a state every entry is absent or idle and no accepted ACQ is left |

A lost or duplicated GRANT, ACTIVE, COUNT or ACTIVE_ACK breaks the token or the reader count, stops the run as an unexpected message, or leaves a register that never frees, which the progress check finds.

Cover points, each of which must be reached in the configurations that can reach it:

- release 1.0: FWD ahead of GRANT, FWD overtaking REL, FWD to an ABANDONED register, GRANT passed on by an ABANDONED register under each policy, NACK freeing an ABANDONED register, NACK and resend after backoff, register reuse while its REL is in flight, REL dropped because TAIL is another register, REL dropped because the lock has no entry, kept poisoned entry granted, kept poisoned entry evicted, clear-poison release, and tile reset in HELD (each policy), BACKOFF, RELEASING and ABANDONED. A reset in WAITING is reached on the path to every ABANDONED cover.
- home rules: a reader joining the known-active group, opening a waiting group, joining a waiting group and granted by the home into a group not yet known active, a writer queued behind the known-active group and closing a waiting group (also with TAIL empty), ACTIVE(k, W) and ACTIVE(open) taken, ACTIVE(open) from a former leader ignored, the drain writer granted, c below zero, a reader REL with a FWD in flight, a reader REL lowering the waiting group size, a waiting group of size 0 that a reader joins, a writer closes or its ACTIVE(open) ends, a closed group releasing while a newer group waits (4-tile configuration only, because it needs 4 acquires), a poisoned entry kept after its last reader, a kept poisoned entry granted to a reader, and a poisoned entry of a reader group kept from eviction.
- tile rules: a reader passing a GRANT on its own GRANT, on a FWD while HELD and on a FWD while RELEASING, a GRANT passed on by an ABANDONED reader, a link-only FWD and a FWD naming a writer at a reader, a RELEASING writer granting a reader, a COUNT parked in WAITING, HELD and ABANDONED, a parked COUNT sent on as ACTIVE(k, W), a COUNT answering ACTIVE(open), and tile reset in HELD as a reader and in ACTIVATING.

### Planted faults

Each switch is false in the model and set to true in a build copy by `make -C dv/murphi msg-fault-SWITCH`. The run must stop on the check named here, and the trace is kept under `dv/tests/cases/murphi/` as `rw_<switch in lower case>_trace.txt` for a directed test. Tiles are T0, T1 and T2, and L and M are the two locks.

| switch | fault | check that fails | steps |
|---|---|---|---|
| `EVICT_BUSY_ENTRY` | eviction takes any poisoned entry with an empty TAIL, as release 1.0 did (design review W1) | exactly one token per lock | 12 |
| `READER_REL_NO_POISON` | a reader's REL carries poison 0 instead of its grant's poison (design review W3) | grant poison differs from the lock's mark | 13 |
| `READER_GRANTS_WRITER` | a reader passes its GRANT to a writer named by a FWD that is not link-only | exactly one token per lock | 11 |
| `EARLY_DRAIN_GRANT` | a writer that closes a waiting group is made drain writer at once, and the home grants it when c is zero without waiting for the group's ACTIVE | exactly one token per lock | 6 |

The traces run as follows. The first two need the poison policy, and the other two fail under either policy. With 2 threads a run may record a different trace, so a directed test is written from the trace file and not from this list.

- `EVICT_BUSY_ENTRY`: T1 launches ACQ(W) L, T2 ACQ(R) L and T0 ACQ(W) M, and T1 and T2 are reset while waiting. The home grants L to T1 and forwards T2 to it. T1 passes a poisoned GRANT to T2 and sends ACTIVE(open). T2 releases at once, and its REL empties TAIL. T0's ACQ M then evicts L while the ACTIVE(open) is still in flight.
- `READER_REL_NO_POISON`: T1 launches ACQ(W) L, T2 and T0 ACQ(R) L, and T1 and T0 are reset while waiting. The home grants T1 and forwards T0 to it. T1 passes a poisoned GRANT to T0, whose REL carries poison 0 and empties TAIL before the ACTIVE(open) arrives. The home grants T2 with poison 0.
- `READER_GRANTS_WRITER`: T1 launches ACQ(W) L, T2 ACQ(W) L and T0 ACQ(R) L, and T1 is reset while waiting. The home grants T1, forwards T0 to T1, and on T2's ACQ forwards T2 to T0 and sends COUNT to T1. T1 passes its GRANT to T0 with ACTIVE(open), and T0 passes a GRANT to T2.
- `EARLY_DRAIN_GRANT`: T1 launches ACQ(W) L, T2 ACQ(W) L and T0 ACQ(R) L. The home grants T1, opens T0's group behind it and, on T2's ACQ, grants T2 while T1's GRANT is still in flight.

With the token invariant removed, a development run of `READER_GRANTS_WRITER` stopped on "grant order differs from acceptance order" and one of `EVICT_BUSY_ENTRY` on "ACTIVE for an absent lock", so the token invariant is not the only check that sees these faults.

### Left out

- PURGE and PURGE_DONE, and the port staying closed until PURGE_DONE. A reset tile may acquire again at once, which allows more behaviour than the hardware.
- STAT messages, counters and the wait counter.
- Window state, the STATUS shared bit, blocking WAIT reads and the clock-gate handshake.
- In the 3-tile reader-writer configuration, more than 3 acquires in one run. Queues of four registers on one lock, such as a group closed by a second writer while an earlier group is still active, or a group opened behind a writer whose closed group has not yet sent its ACTIVE(k, W), are reached only in the 4-tile configuration, which has one lock, so they are never combined with NACK, eviction or two busy registers on one tile. The 3-tile configuration with 4 acquires, and the 4-tile configuration with 2 NEXT registers per tile, each with only 1 reset, did not finish inside 300 s in development runs.
- The design review's W1 sequence in full (a writer holding beside the reader after the eviction), which needs 5 acquires. The model reaches the same faulty eviction in a shorter form, with the group's ACTIVE(open) still in flight.
- More than 2 resets in one run, more than 2 locks, tables with more than one way, and groups of more than 6 readers (c is modelled from -6 to 6).
- Timing. NACK_BACKOFF is any delay, the lease timer is not modelled, and neither are the latency bounds of reader-writer queue locks.

## Home pipeline model (qlock_home_pipe.m)

### Pipeline shape

The home is modelled as three stages with no stall between them.

| stage | cycle | work |
|---|---|---|
| 0 | c | input queue head accepted, set read issued |
| 1 | c+1 | read data returned, merged with the write made at the read edge |
| 2 | c+2 | merged with the write of the request directly ahead, decide, write the set at the end of the cycle, push up to two messages |

The table is a one-read, one-write RAM that returns old data when a read meets a write to the same row at the same edge. Each table write stores the whole set with every field of its entries, and one register keeps the last write (set and data) for the merges. A request accepted in cycle c misses exactly two writes: the one at the end of cycle c (merged as it leaves stage 1) and the one at the end of cycle c+1 (merged in stage 2). Writes are made for every request, including NACK, a dropped REL and an ACTIVE that gets no answer, with the row unchanged.

| item | modelled as |
|---|---|
| table | 2 sets of 2 ways. The main lock and two fill locks share set 0, so set 0 overflows, and the far lock is in set 1. The fill locks take the same requests and are symmetric (scalarset) |
| entry | lock, TAIL (valid, requester, mode), poisoned, c, known-active, drain writer (valid, requester), leader (valid, requester), waiting group size and closure count. A group waits while its leader is valid, also with a size of 0, and idle fields are undefined |
| requesters | 2 tiles, symmetric (scalarset), with one NEXT register each |
| requests on the main lock | ACQ(W) and ACQ(R), REL(W) and REL(R) each with either poison flag, ACTIVE(open) and ACTIVE(1, W) each with either poison flag, where W is the other requester |
| requests on the fill and far locks | ACQ(W) |
| request bounds | at most 4 per run, at most one per cycle into an input queue of 2 |
| decision | rules 1 to 7 and the idle-entry rule of the interface specification, applied to one request per cycle |
| sweep | 2 rows, one per cycle after reset. The table starts undefined, and requests wait in the input queue until the sweep has ended |
| outputs | a forward queue (FWD, COUNT) and a response queue (GRANT, REL_DONE, NACK, ACTIVE_ACK) of 6 entries each, drained by a network ready input chosen each cycle, one message per queue per cycle. An entry can leave in the cycle it is written |
| stall | a request is accepted only while each output queue has room for the most messages its kind can push there and for those of every request in flight, so stage 2 never stalls |

| request | forward slots | response slots |
|---|---|---|
| ACQ(W) | 2 | 1 |
| ACQ(R) | 1 | 1 |
| REL(W) | 0 | 1 |
| REL(R) | 0 | 2 |
| ACTIVE | 0 | 2 |

The inputs are any sequence of these requests, not only those that the protocol sends, so an entry can reach states that the protocol never reaches (a REL(R) from a writer that is TAIL, for example). The decision handles such states by taking the first matching case in a fixed order, which is listed with the decisions for the specification. Two inputs of this kind meet the counters of decision 24. A REL(R) that finds a leader with a group size of 0 lowers c, so the size cannot wrap, and an ACTIVE(k, W) with no closure counted leaves the count at 0. The protocol properties of reader-writer locks are checked by the message model. This model checks that the pipeline makes the same decisions as a serial home.

Read data that a complete merge will replace is undefined in the clean run to keep the state count down. The field fault switches read that data, so it is kept when one of them is set.

### Properties

| property | form |
|---|---|
| ownership and data | stage 2 asserts that its merged row equals the serial table's row, that both of its messages equal the serial messages, and that the row it writes equals the serial table's row. After every cycle the table equals the serial table (invariant) |
| exclusive traffic as in release 1.0 | an exclusive request on a set that holds no reader state must give the row and the single message of the release 1.0 decision, which the model keeps for this check. A set holds no reader state when every entry has c = 0, known-active clear, no drain writer, no waiting group, an exclusive or empty TAIL, and the poisoned flag set if TAIL is empty |
| one operation per cycle | an exclusive request at the head of the input queue must be accepted when only exclusive requests are in flight and both output queues are empty. Its message is then pushed two cycles after acceptance, as in release 1.0 |
| mutual exclusion and FIFO at the home | while the main lock has seen exclusive requests only: a home GRANT only while its token is at home, a FWD only to the last accepted requester, naming the new one, and REL_DONE only to that requester |
| no lost or duplicated message | output overflow stops the run, and at quiescence the main lock's token state agrees with the table while it has seen exclusive requests only |
| one entry per lock | invariant over the ways of a set |
| no deadlock | stuck-mode deadlock detection, and liveness: the pipeline and outputs can always drain |
| uncleared rows | a request that reads a row before the sweep wrote it compares an undefined row and fails |

Cover points, each of which must be reached:

- release 1.0 cases: each merge, FWD, NACK, dropped REL(W), kept poisoned entry granted, kept poisoned entry evicted, a request waiting for the sweep, the input held by the outputs, three exclusive requests in flight, and an exclusive request compared with the release 1.0 decision
- acquires: a shared acquire of a free lock, a reader joining the known-active group with a link-only FWD, a reader opening a waiting group, a reader joining a waiting group by FWD, a reader granted by the home before its group is known active, a writer becoming the drain writer, a writer closing a waiting group with FWD and COUNT, and with an empty TAIL
- releases: c below zero, a reader release lowering the waiting group size, a leader recorded with group size 0, the poisoned flag taken from a reader release, a reader release answered by REL_DONE and one without answer, the drain writer granted on a reader release, a group ending that frees the entry, a group ending that leaves an idle poisoned entry, and a busy poisoned entry with an empty TAIL kept from eviction (the ACQ is NACKed)
- ACTIVE: ACTIVE(open) answered, also for a group of size 0, ACTIVE(open) from a writer that is not the leader ignored, ACTIVE(k, W) taken, ACTIVE(k, W) taking a closure away, and the drain writer granted on ACTIVE

### Fault switches

Each switch must make the run fail on one of the serial comparisons of stage 2 (`make -C dv/murphi faults`).

| switch | fault |
|---|---|
| NO_BYPASS_S1 | the stage 1 merge is removed |
| NO_BYPASS_S2 | the stage 2 merge is removed |
| EARLY_SWEEP_DONE | requests are accepted one cycle before the sweep ends |
| NO_BYPASS_MODE | the merges leave out the TAIL mode |
| NO_BYPASS_COUNT | the merges leave out c |
| NO_BYPASS_ACTIVE | the merges leave out known-active |
| NO_BYPASS_DRAIN | the merges leave out the drain writer (valid and requester) |
| NO_BYPASS_SIZE | the merges leave out the waiting group size |
| NO_BYPASS_LEADER | the merges leave out the leader requester |
| NO_BYPASS_LEADER_VALID | the merges leave out the leader valid bit |
| NO_BYPASS_CLOSURES | the merges leave out the closure count |
| EVICT_EMPTY_TAIL | stage 2 evicts by the release 1.0 rule, any entry with an empty TAIL |
| SINGLE_PUSH | stage 2 pushes only the first of two messages |

A field switch leaves its field out only of an entry that the write updated in place (same lock in the stale and the written entry), so the failure it causes is a value difference and not the contents of an empty way. EVICT_EMPTY_TAIL and SINGLE_PUSH change the decision of stage 2 only, and fail on the output comparison. The other switches fail on the row comparison.

### Left out

- The hash from lock address to slice and set, the 256-set by 4-way size and the 128-cycle length of the sweep.
- Way masks. A write carries the whole set, so a design that writes one way with a mask must merge per way.
- The RTL's queue depths and its room flags registered one cycle early. The model checks room in the cycle of acceptance against 6 entries per queue.
- Reader requests and ACTIVE on the fill and far locks, so two entries with reader state never share a set, and REL on those locks.
- More than one NEXT register per tile, more than 4 requests in one run, and group sizes above 1 in ACTIVE(k, W). A REL(R) while a closure is counted and a newer group waits needs 5 requests, so the pipeline never decides it. The message model reaches it in the 4-tile configuration.
- The has_succ flag of REL, which no home rule reads.
- Counters (including ACQ_SHARED and DRAIN_GRANT), error records for ErrPoisonEvicted, the STAT path and PURGE markers.

## Counterexamples found during development

Each case lists the model's message order, the check that failed, and a directed top-level test with 3 tiles (T0, T1, T2) and 2 locks (A, B). Where a NACK is needed, the test first fills the set of the lock with four other locks held by T0, because the hardware table has 4 ways.

### 1. FWD reaches an ABANDONED register

Run with the contract's tile rules as written, where a FWD is expected only in WAITING and HELD. Order: T1 ACQ A, T2 ACQ A, T1 reset (WAITING becomes ABANDONED), home GRANT to T1, home FWD to T1 naming T2, T1 takes the FWD. Failed: "FWD in unexpected state".

Test: T0 holds A. T1 launches LOCK_ACQ A, and after its ACQ has reached the home T2 launches LOCK_ACQ A. Reset T1 while its window is PENDING, stepping the reset cycle across the arrival of the FWD at T1. T0 releases A. Expected: T2 is granted exactly once, with poison 1 under the poison policy and 0 under the release policy, and T1 holds no NEXT register after recovery.

### 2. NACK reaches an ABANDONED register

Run with the contract's tile rules as written, where a NACK is expected only in WAITING. Order: T1 ACQ B, T2 ACQ A, T1 reset, home takes T2's ACQ (A takes the only way), home NACKs T1's ACQ, T1 takes the NACK while ABANDONED. Failed: "NACK in unexpected state".

Test: fill the set of A and B, then T1 launches LOCK_ACQ B and is reset while the NACK is in flight (step the reset cycle across the NACK round trip). Expected: after recovery T1 completes eight LOCK_ACQ launches on free locks with code OK, so no NEXT register was left busy.

### 3. Backoff register kept as ABANDONED

Run with tile reset turning a BACKOFF register into ABANDONED instead of freeing it. Order: T2, T0 and T1 queue on A, which takes the only way, T1's ACQ B is NACKed and waits in BACKOFF, T1 is reset, and A is handed down the queue and freed. Failed: deadlock, because the former BACKOFF register waits for a GRANT that never comes.

Test: set NACK_BACKOFF to 1,000 cycles, fill the set of B, let T1's LOCK_ACQ B be NACKed, and reset T1 during the backoff. Expected: eight LOCK_ACQ launches on T1 after recovery complete with code OK.

### 4. The reference design's release rule

The reference design's home, on a release from a core that is not TAIL, sends the grant to TAIL (Fast and scalable lock methods for video coding on many-core architecture, Section 3). With that rule, the recorded trace is: T1 ACQ A, T2 ACQ A, T1 reset, home GRANT to T1, home FWD to T1 naming T2, T1 takes the GRANT before the FWD and passes the lock on by REL, home takes the REL with TAIL = T2 and grants T2. The FWD still on its way to T1 will grant T2 a second time. Failed: "exactly one token per lock".

A second run without resets fails the same check after T1 holds A, T2 queues behind it, T1 releases by REL before the FWD arrives, and the home grants T2. A third run, with the token and order checks removed and duplicate grants ignored, reached two holders: T1 holds A, T0 and T2 queue behind it, T1 releases by REL before its FWD arrives, the home grants T2 (TAIL), T1 takes the FWD and grants T0, and T0 and T2 both hold A. Failed: "mutual exclusion".

Test: T0 holds A. T1 and then T2 launch LOCK_ACQ A. T0 releases A in the window between the acceptance of T1's ACQ at the home and the arrival of the FWD at T0, stepping the release cycle across that window. Expected: T1 is granted, then T2 only after T1 releases, never both at once, and T0's LOCK_REL completes OK at once.

### 5. Requests of one tile taken out of order

Run with the home allowed to take any queued request of a tile. Order: T1 ACQ A, T2 ACQ A, T1 reset, home GRANT to T1, home FWD to T1 naming T2, T1 takes the GRANT and sends REL, T1 takes the FWD and grants T2, T1 reuses the same register for ACQ A, the home takes that ACQ before the stale REL (FWD to T2, TAIL = T1), then takes the REL, finds TAIL equal to the releaser and frees A. Failed: "exactly one token per lock". The ordering rule of the network (same class, source and destination) is what keeps a reused register safe (design review Q1).

Test: T0 holds A in its lowest NEXT register. T1 launches LOCK_ACQ A. T0 releases A before the FWD arrives (step the release cycle as in case 4), and T0 launches LOCK_ACQ A again as soon as its LOCK_REL completes, so the same register is reused. Expected: T1 is granted, T0 is granted only after T1 releases, and a LOCK_ACQ A from T2 during T1's hold waits.

### 6. Pipeline without the stage 1 merge

Order, one request per line of the input queue: ACQ 0 from r1, ACQ 0 from r0 accepted back to back after the sweep, then ACQ 0 from r0 accepted two cycles after the second. The third request reads set 0 at the edge at which the second writes it and sees TAIL = r1. Failed: "stage 2 row differs from the serial table" (the home would FWD to the first requester twice).

Test: T0, T1 and T2 launch LOCK_ACQ A so that their ACQs reach the home in cycles f, f+1 and f+3 (step the launch offsets by one cycle around this pattern). Expected: GRANT to the first, FWD to the first naming the second, FWD to the second naming the third, and grants in that order after each release.

### 7. Pipeline without the stage 2 merge

Order: two ACQs of lock 0 accepted in consecutive cycles. The second decides on a row read before the first wrote its entry. Failed: "stage 2 row differs from the serial table" (the home would grant both).

Test: T1 and T2 launch LOCK_ACQ A so that their ACQs reach the home in consecutive cycles. Expected: one GRANT and one FWD, and the second tile is granted only after the first releases.

### 8. Requests accepted one cycle before the sweep ends

Order: ACQ 3 waits during the sweep and is accepted in the cycle in which the sweep writes set 1, its own set. The read returns the uncleared row. Failed: "stage 2 row differs from the serial table".

Test: start from random table contents (Verilator random reset values), and launch LOCK_ACQ on a lock whose set is among the last rows the sweep writes, in the first cycle after reset ends. Expected: no NACK, GRANT after the sweep ends, and INIT_STATUS bit 0 reads 1 before the GRANT arrives.

### 9. A closed group's release counted against the next waiting group

Run with an earlier form of reader-writer decision 24, without the closure count, in which every REL(R) that reached the home while known-active was clear and a leader was recorded lowered the group size. The 4-tile configuration failed. Order: T2 ACQ(W) A, T3 ACQ(W) A, T0 ACQ(R) A and T1 ACQ(R) A are launched, and T2 and T1 are reset while waiting. The home takes T2's ACQ (GRANT), T1's ACQ (opens a group with leader T2), T3's ACQ (closes it with a FWD to T1 naming T3 and COUNT(1, T3) to T2) and T0's ACQ (opens a second group behind T3, leader T3). T2 takes the FWD and its GRANT, passes the GRANT to T1 and sends ACTIVE(open). T1 releases at once, and its REL(R) is in flight while known-active is clear and T3 is recorded as leader. Failed: "group size counts the waiting members". Taken by that rule, the REL would lower the size of T0's group instead of c, and the ACTIVE(1, T3) that T2 sends on its COUNT would leave c at 1, so T3 would never be granted.

Test: this case needs four tiles (T0 to T3). T2 holds A. T1 launches LOCK_ACQ(R) A, then T3 LOCK_ACQ(W) A, then T0 LOCK_ACQ(R) A, each after the previous ACQ has reached the home. T2 releases A, and T1 releases as soon as it is granted. Step T1's release cycle so that its REL reaches the home before T2's ACTIVE(1, T3). Expected: T3 is granted after T1 releases, T0 after T3 releases, and the lock is free afterwards.

## Decisions for the specification

1. A FWD that reaches an ABANDONED register records the successor. The register passes the lock to it when its GRANT arrives. (Case 1)
2. A NACK that reaches an ABANDONED register frees it. The tile cannot know at reset time that its ACQ was NACKed, because the NACK may still be in flight. (Case 2)
3. Tile reset frees a BACKOFF register at once and turns a WAITING register into ABANDONED. A RELEASING register completes normally on REL_DONE or FWD. (Case 3)
4. DUP_LOCK counts a register in BACKOFF as waiting for its lock, beside WAITING, HELD and ABANDONED. The model applies this refusal.
5. A FWD never names a register of the tile that receives it. The model asserts this over every reachable state, and it depends on decision 4 and on the request ordering rule. The agent may carry the same assertion, and a tile-to-self handoff GRANT is never needed.
6. Recovery never drops the poison mark. A HELD register released by reset passes its held poison under the release policy and poison 1 under the poison policy. An ABANDONED register passes the poison of the GRANT it received, set to 1 under the poison policy.
7. The home drops a REL that misses the table, or hits an entry whose TAIL is another register or empty, without an error record. Both occur in normal operation (the first after a later holder freed the lock, the second after a poisoned release kept the entry).
8. After a kept poisoned entry is evicted, the next GRANT of that lock reports poison 0. The lost mark is known only from the ErrPoisonEvicted record.
9. An agent takes the lowest-numbered FREE NEXT register for an acquire. The directed test of case 5 depends on it to reuse a register.
10. The home's same-set merge covers two writes, the one at the edge where the request's read is issued and the one made by the request directly ahead. This holds for a RAM that returns old data on a read that meets a write to the same row. (Cases 6 and 7)
11. Queue-lock requests are accepted from the cycle after the last sweep write, and never in the cycle of that write. (Case 8)
12. The home accepts a request only while each output queue has room for it and for every request in flight, and the pipeline never stalls between stages. A stall inside the pipeline would change the distances the merges of decision 10 rely on.

## Reader-writer decisions for the specification

The Camiguin-SYNC architecture, section Reader-writer queue locks, leaves these points open. The model takes them as stated, and the numbers are kept stable so that other documents can refer to them.

| number | decision |
|---|---|
| 1 | The NEXT register states are those of release 1.0 plus ACTIVATING. Only a writer enters ACTIVATING, after it has granted a reader successor with no COUNT parked and sent ACTIVE(open). It leaves on exactly one of ACTIVE_ACK, which frees it, or COUNT, on which it sends ACTIVE(k, W) and is freed. |
| 2 | A NEXT register adds its own mode, the successor's mode and link-only flag, and a parked COUNT (valid, group size k, drain writer tile and NEXT index). Its poison field keeps the poison of its own grant in both modes. |
| 3 | WAITING accepts GRANT, FWD, NACK and, for a writer, COUNT. HELD accepts FWD and, for a writer, COUNT. RELEASING accepts REL_DONE and FWD. ABANDONED accepts GRANT, FWD, NACK and, for a writer, COUNT. ACTIVATING accepts ACTIVE_ACK and COUNT. FREE and BACKOFF accept nothing. Any other message is a protocol error, and a link-only FWD never reaches a writer nor a COUNT a reader. |
| 4 | A COUNT always finds its writer with the reader successor already recorded, because the FWD naming that reader was sent earlier on the same forward channel. In WAITING, HELD or ABANDONED the COUNT is parked. In ACTIVATING it makes the register send ACTIVE(k, W) at once. It never reaches RELEASING, because the FWD that ends RELEASING was sent before it. |
| 5 | A writer that releases with a reader successor (from HELD, on a FWD while RELEASING, or as an ABANDONED writer passing its GRANT) sends GRANT to the reader, then ACTIVE(k, W) if a COUNT is parked, which frees the register, or ACTIVE(open), which moves it to ACTIVATING. The GRANT and every ACTIVE of that release carry the same poison flag. |
| 6 | A reader passes a GRANT only to a reader named by a FWD that is not link-only. It passes it when its own GRANT arrives, at once on such a FWD while HELD, or on such a FWD while RELEASING, and the passed GRANT carries the poison of its own grant. A FWD naming a writer, or a link-only FWD, only records that a successor exists, so that the reader's REL can report it. |
| 7 | Every reader release sends REL(R) with has_succ and the poison of the reader's grant. With has_succ = 1 the register is freed at once, because the home sends nothing back. With has_succ = 0 it enters RELEASING and ends on exactly one of REL_DONE or FWD, granting the named reader first if the FWD requires it. |
| 8 | ACTIVE carries the lock, the leader's tile and NEXT index, the open flag, for open = 0 the group size k and the drain writer (tile, NEXT index), and the poison flag passed to the group. The home sets the entry's poison flag from ACTIVE(k, W) and from an ACTIVE(open) that it answers, and ignores an ACTIVE(open) whose sender is not the leader of the waiting group at the tail. |
| 9 | An abandoned reader that receives its GRANT first passes it as in decision 6 and then releases at once as a reader, with the poison of that GRANT and nothing added under either policy. On a FWD it records the successor, and on a NACK it is freed. Tile reset releases a HELD reader normally with the poison of its grant. |
| 10 | Tile reset leaves an ACTIVATING register as it is, because it holds nothing and must still take its ACTIVE_ACK or COUNT. DUP_LOCK does not count ACTIVATING, as it does not count RELEASING, because the register has already passed the lock on. |
| 11 | c is negative only while a group closed by COUNT has members that released before its ACTIVE(k, W) arrived (decision 24). Once the group is known active, c equals its readers that have not released plus their RELs in flight. The model allows c from -6 to 6. |
| 12 | The home recognises a waiting reader group at the tail by a recorded leader, which has its own valid bit (decision 24), and the known-active tail group by known-active with no drain writer. The two never exist together. The leader is cleared when the group closes (COUNT sent) or when its ACTIVE(open) is answered. |
| 13 | An entry is idle when TAIL is empty, c = 0, known-active is clear, no drain writer is recorded, no waiting group is recorded and the closure count is 0. Only an idle entry is freed or kept. When rule 7 finds c = 0 with no drain writer and TAIL empty, a poisoned entry is kept idle with known-active cleared, and a clean one is freed. |
| 14 | When a set has no free way, eviction takes the lowest-numbered way whose entry is idle, which is always a kept poisoned entry. An entry that is not idle is never evicted, whatever its TAIL, and the ACQ is NACKed instead. |
| 15 | ACQ(R) on a kept idle entry follows rule 1 with a GRANT carrying poison 1 (c = 1, known-active, TAIL = R), and the entry keeps its poison flag for later direct grants to the group. ACQ(W) on a kept idle entry follows release 1.0 (GRANT with poison 1). |
| 16 | The entry's poison flag is read only for the home's own grants. The home clears it whenever it grants a writer (rule 7 or a kept idle entry), and it is set again by ACTIVE, by a reader's REL while the group is not known active, or by a poisoned writer's REL that keeps the entry. |
| 17 | A writer's REL keeps release 1.0's rule. When TAIL equals the releasing writer the entry records no group (c = 0, known-active clear, no drain writer, no waiting group), and the model asserts this. A reader's REL always finds its entry, because an entry with a reader still to release is never idle. |
| 18 | The FWD that rule 4 sends to the TAIL reader of a waiting group names the writer with link-only = 0, and the FWD that it sends behind the known-active group is link-only. A reader treats both alike, as in decision 6. |
| 19 | An accepted request reserves in each output queue the most messages its kind can push there: ACQ(W) 2 forward and 1 response, ACQ(R) 1 and 1, REL(W) 0 and 1, REL(R) and ACTIVE 0 and 2. The home accepts a request only while both queues have room for it and for every request in flight, so the pipeline never stalls between stages. With queues of 6 an exclusive-only stream keeps one request per cycle while the network takes one message per queue per cycle. Under backpressure an ACQ(W) holds two forward slots, so the input stalls earlier than in release 1.0. |
| 20 | When one request has two messages, both are pushed in the cycle of its decision in this order: GRANT to the new reader before the link-only FWD to the TAIL reader (rule 2), FWD to the TAIL reader before COUNT to the leader (rule 4), REL_DONE or ACTIVE_ACK before the home's grant of the drain writer (rule 7). The forward queue must take two entries in one cycle. |
| 21 | Rule 7 is tested after a REL(R) and after an ACTIVE that the home takes, the only requests that lower c or set known-active. An ACQ never triggers rule 7. |
| 22 | The home reads no has_succ flag. A REL(R) from a reader that is not TAIL gets no answer with either value, so the pipeline model leaves the flag out. |
| 23 | The pipeline model sends any sequence of requests, so its decision must also cover entries the protocol never reaches. It takes the first matching case in this order. ACQ(W): TAIL is a writer (FWD to TAIL), a waiting group (rule 4 close), known-active with no drain writer (rule 4 drain), TAIL is a reader (plain FWD to it), otherwise GRANT with the entry's poison, which is then cleared. ACQ(R): TAIL is a writer (rule 3 open), a waiting group (rule 3 join, FWD or home GRANT), known-active (rule 2), TAIL is a reader (plain FWD to it), otherwise rule 1 (GRANT, c + 1, known-active). REL(W) from TAIL on an entry that is not idle empties TAIL, takes the poison flag from the REL and keeps the entry. REL and ACTIVE on a lock with no entry are dropped. ACTIVE(k, W) replaces a recorded drain writer. For inputs the protocol sends these cases reduce to rules 1 to 7 and decisions 13 to 17. |
| 24 | The entry adds a closure count, the number of reader groups closed by COUNT whose ACTIVE(k, W) the home has not yet taken. Rule 4's closing case adds one and ACTIVE(k, W) takes one away. A REL(R) that reaches the home while known-active is clear, the closure count is 0 and a leader is recorded comes from the waiting group at the tail. It lowers the group size by one instead of c and sets the entry's poison flag as rule 5 says, and its TAIL handling is unchanged. Every other REL(R) lowers c. The leader has its own valid bit, because the group size can reach 0 while the leader's ACTIVE(open) is still on its way, and that ACTIVE is still taken (c plus the size, known-active set, ACTIVE_ACK, and rule 7 at once when c is 0). The group size then counts the members of the waiting group that have not released, and c is never below -k of the oldest closed group, so neither field can wrap when readers release and rejoin while an ACTIVE(open) is delayed. An entry is idle only when its closure count is 0 as well. (Case 9) |

## CHI completer port model (chi_port.m)

The model runs one slice's CHI subordinate port against its partner on the interconnect, one message at a time. It holds the link layer of RXREQ, RXDAT, TXRSP and TXDAT with their L-credits and both LINKACTIVE handshakes, the tracker and its issue order, the port's generation, the AMO unit shared with a tile, and pulses of rst_ni and chi_rst_ni at any step. It checks the link rules of the AMBA CHI Architecture Specification, Issue F.b, chapters B13 and B14, the write and atomic flows of sections B2.3.3 and B2.3.9.6, and the completion ordering of section B2.6.2, together with the port's own rules that the serial order at the word is the CHI request order and that no answer from before a reset reaches a request after it.

### Scope

The make targets build three configurations from the one file.

| target | CHI requests | tile operations | deactivations by the partner | rst_ni | chi_rst_ni |
|---|---|---|---|---|---|
| `chi_port` | 2 | 1 | 1 | 1 | 1 |
| `chi_port_full` | 3 | 1 | 1 | 0 | 0 |
| `chi_port_reuse` | 3 | 0 | 1 | 0 | 2 |

All three have 3 tracker entries, 2 REQ credits, 1 credit on each other channel, 3 TxnIDs, an AMO queue of 2 and a generation of 1 bit. Two requests and a tile operation are the fewest at which CHI requests collide with each other and with the tile at one word. The third request of `chi_port_full` fills the tracker, so REQ credits wait for an entry and not only for the limit. In `chi_port_reuse` the second chi_rst_ni brings the generation back to the value that an operation from before the first one still carries in the AMO unit, so the drain rule alone must keep its answer from the entries taken after the resets. Each configuration drops the cover points it cannot reach.

| item | modelled as |
|---|---|
| partner | an HN-F that sends ReadNoSnp, WriteNoSnpPtl, AtomicStore ADD and AtomicLoad ADD to one 8-byte word, and ReadNoSnp to alias 3, which stands for every refused request, each with the lowest free TxnID, and write data after DBIDResp, in any order between transactions. It raises TXLINKACTIVEREQ when it has a request or data to send or when its receive link is activated, and lowers it once per run at any step in RUN |
| handshakes | RXLINKACTIVEREQ and ACK and TXLINKACTIVEREQ and ACK as shared signals. Both sides keep the output order of section B14.6.3.4, and a transmitter raises its request only from STOP and lowers it only from RUN |
| inbound channels | RXREQ and RXDAT are FIFOs as deep as their credit limits and carry protocol and link flits. A credit reaches the partner in the cycle it is sent |
| outbound channels | the partner takes a TXRSP or TXDAT flit in the cycle it is sent. It sends credits in RUN and may still send them after the port's TXLINKACTIVEREQ falls, and the port must return those by link flits |
| tracker | entries with opcode, TxnID, DBIDResp owed, data slot, phase (waiting, issued, answered), result and error, taken lowest first. The issue queue keeps the waiting entries in request order. At its head a refused request completes in the port, and any other request enters the AMO unit |
| generation | one value of the port, counted modulo 2 and advanced by each pulse of either reset. Every operation carries it into the AMO unit |
| AMO unit | one queue of 2 operations from the port and the tile, in any interleaving at its input. The head executes atomically on the word at any later step, so an operation can stay in the unit for any number of steps and no bound on the unit's latency is assumed. Its answer goes to the entry it names |
| drain level | the slice's count of CHI operations in the AMO unit is the number of CHI operations in the queue. The port's drain flag is set by chi_rst_ni while that count is not zero and cleared at the step the count reaches zero |
| data | values 0 to 3. The write data and operand of transaction t are t + 1, so stores and adds of different requests do not commute |
| rst_ni | flushes the AMO queue and the tile's operation, zeroes the word and clears the drain flag. The slice then stays in reset (rst_ni low and the first 3 cycles after it) and in the zeroing for any number of steps each |
| chi_rst_ni | returns both link layers to STOP with no credit, drops the flits on the wires, clears the tracker and the partner, and leaves the AMO unit as it is |

Requests carry their TxnID and the AMO unit's operations carry the TxnID and an orphan mark (issued before a chi_rst_ni) as check fields that the hardware does not have. Idle entries, idle transactions, empty channel and queue slots and unused flit fields are undefined to keep the state count down.

### Properties

| property | form |
|---|---|
| credit counts | invariant: on RXREQ and RXDAT the port's count of credits sent and not yet returned equals the partner's credits plus the flits on the wire. Every count is a range type bounded by its limit, so an overflow stops the run |
| credits only against free entries | invariant: REQ credits sent and not yet returned never exceed the free tracker entries |
| no flit without a credit | every send asserts that the sender holds a credit, and every receive asserts that the receiver is not in STOP |
| deactivation returns every credit | invariant: a link in STOP has no credit and no flit outstanding on any of its channels |
| completion structure | the partner keeps each transaction's state. DBIDResp only once and only for a request with data, Comp only for WriteNoSnpPtl and AtomicStore after their data, CompData only for ReadNoSnp and AtomicLoad (after the data for AtomicLoad). A response for an idle transaction stops the run, so no request is completed twice |
| completion after execution | every Comp, CompData or CompDBIDResp must find its request executed at the AMO unit or completed with an error |
| errors | a completion carries an error exactly when its request is an alias 3 request, had not executed at rst_ni, or reached the port while the slice was in reset. A request that reaches the port during the zeroing executes normally |
| order | the model records each request as the port takes it. Every CHI operation that the AMO unit executes must be the oldest recorded one not yet executed, so a request completed with an error never reaches memory |
| values | a reference word, updated by its own function of the opcode table in the recorded order and at the tile's operation, equals the word after every step, and the tile's result and every CompData value equal the reference value at execution |
| stale answers | an entry that takes the answer of an operation issued before a chi_rst_ni stops the run |
| deadlock freedom | stuck-mode deadlock detection, with one idle rule enabled only when nothing is outstanding |
| progress | liveness: from every reachable state a state with no transaction outstanding, no busy entry, no operation in the AMO unit and no flit on the wires can be reached, and in it no recorded request is left |

A lost flit leaves a transaction that never completes, which the progress check finds, and a duplicated one meets an idle transaction or entry.

Cover points, each of which must be reached in the configurations that can reach it: write data ahead of an older request's data, a tile operation ahead of a CHI issue and between CHI operations, the partner deactivating with requests outstanding, the port deactivating with responses owed and reactivating to send them, the partner activating to follow the port, a request taken in DEACTIVATE, a REQ credit returned by link flit, a TXRSP credit reaching the port in DEACTIVATE and returned by link flit, a REQ credit held back for a busy entry, a full tracker, a refused request completed while an older operation is in the AMO unit, rst_ni with an operation in the AMO unit and with write data still owed, a request taken while the slice is in reset and one taken during the zeroing, the zeroing ending with a request waiting to issue, a data flit for an entry completed with an error, a write and a read completed with an error, chi_rst_ni with a CHI operation in the AMO unit, the link coming up again while that operation is still there, its answer dropped, and a chi_rst_ni that brings the generation back to the value of an operation still in the AMO unit.

### Planted faults

Each switch is false in the model and set to true in a build copy by `make -C dv/murphi chi-fault-SWITCH`. The checker runs on one thread, so the search is breadth first and the trace, kept as `dv/tests/cases/murphi/chi/chi_<switch in lower case>_trace.txt`, is a shortest one. The CHI traces have a folder of their own because the port's RTL, and with it their top-level replays, does not exist yet.

| switch | configuration | fault | check that fails | steps |
|---|---|---|---|---|
| `ISSUE_ANY_READY` | `chi_port` | any waiting entry whose data is present may issue, not only the oldest | execution order differs from request order | 11 |
| `COMP_WITH_DBID` | `chi_port` | WriteNoSnpPtl and AtomicStore get CompDBIDResp in place of DBIDResp | completion before execution | 9 |
| `CREDIT_BUSY_ENTRY` | `chi_port` | the REQ credit count treats an entry as free once its answer is in, before its completion is sent | REQ credits only against free entries | 12 |
| `GEN_NOT_CHECKED` | `chi_port` | the entry takes an AMO answer without comparing the generation, and `NO_DRAIN_WAIT` is set as well | AMO answer from before the reset taken | 16 |
| `NO_TX_REACTIVATION` | `chi_port` | the port raises TXLINKACTIVEREQ only to follow its receive link, never for responses it owes | deadlock | 19 |
| `NO_DRAIN_WAIT` | `chi_port_reuse` | REQ credits resume after chi_rst_ni without waiting for the AMO unit to drain | AMO answer from before the reset taken | 17 |

`GEN_NOT_CHECKED` is planted together with `NO_DRAIN_WAIT` because the drain rule alone keeps every stale answer from a new entry. Two development runs of `chi_port` with one switch each showed this: with `GEN_NOT_CHECKED` alone no error was found (2,920,303 states), and with `NO_DRAIN_WAIT` alone none either (3,094,609 states), because one chi_rst_ni changes the generation. `chi_port_reuse` with `GEN_NOT_CHECKED` alone also found no error (3,970,877 states). These three runs are not make targets.

The traces run as follows, each with a directed top-level test that uses the testbench's CHI partner model.

- `ISSUE_ANY_READY`: two ReadNoSnp to one word are taken back to back, and the second is issued first. Test: two requests to one word in consecutive cycles with the older one's write data held back, for each pair of opcodes, checking the order of the AMO unit's inputs and the values returned.
- `COMP_WITH_DBID`: a WriteNoSnpPtl is answered before its data has been sent. Test: a write whose data the partner holds back, checking that no Comp arrives before the data and that DBIDResp comes first.
- `CREDIT_BUSY_ENTRY`: a ReadNoSnp to alias 3 and a ReadNoSnp take two entries, the refused one passes the issue point, and a third REQ credit is sent while only one entry is free. Test: withhold TXDAT credits until every entry holds a request that has passed the issue point, refused ones among them, and check that RXREQLCRDV stays low until a CompData is sent.
- `GEN_NOT_CHECKED`: a ReadNoSnp is issued to the AMO unit, chi_rst_ni is pulsed, the link comes up again and gets a REQ credit at once, and a new ReadNoSnp takes the same entry and is issued behind the old operation, whose answer the entry then takes. Test: none at the pins, because the drain rule hides the generation check. A unit test of the port can drive an answer with an old generation into an entry that waits for one and check that it is dropped.
- `NO_TX_REACTIVATION`: the partner sends a WriteNoSnpPtl and a ReadNoSnp and takes its transmit link down at once, the port follows, and both links stop with the write's DBIDResp owed and the read waiting behind it in request order. The trace first uses up the tile operation and both resets, because the stuck check needs every other rule disabled. Test: the partner deactivates in the cycle after its last request, and the port must bring its transmit link up and complete both.
- `NO_DRAIN_WAIT`: a ReadNoSnp is issued to the AMO unit, chi_rst_ni is pulsed twice so that the generation wraps, the link comes up and gets a REQ credit at once, and a new ReadNoSnp takes the same entry and is issued behind the old operation, whose answer the entry then takes. Test: pulse chi_rst_ni while a CHI ReadNoSnp is inside the AMO unit, with tile AMOs keeping the unit busy and the mesh output full, bring the link up at once, and check with an assertion on the slice's count that no REQ credit is sent while the count is above zero. Then send a ReadNoSnp to the same word with a tile AMO that changes the word between the two, and check that exactly one CompData arrives with the reference model's value. Repeat with eight chi_rst_ni pulses in a row, so that the 3-bit generation wraps.

### Results

Measured with two runs of `make -C dv/murphi chi chi-faults`. The first generated and compiled every verifier and took 4 min 38 s at a load of 3 to 6 on 8 cores, and the second reused them and took 4 min 48 s while a layout raised the load to 10 to 16. Peak memory is from separate runs of the same verifiers under `/usr/bin/time`.

| target | states | rules fired | check time | peak memory |
|---|---|---|---|---|
| `chi_port` | 2,920,303 | 14,730,939 | 52 to 55 s | 200 MiB |
| `chi_port_full` | 4,661,004 | 20,352,251 | 115 to 127 s | 318 MiB |
| `chi_port_reuse` | 3,970,877 | 18,069,437 | 68 to 69 s | 281 MiB |
| `chi-fault-ISSUE_ANY_READY` | fails after 11 steps, 10,788 states | | under 1 s | |
| `chi-fault-COMP_WITH_DBID` | fails after 9 steps, 1,402 states | | under 1 s | |
| `chi-fault-CREDIT_BUSY_ENTRY` | fails after 12 steps, 22,461 states | | under 1 s | |
| `chi-fault-GEN_NOT_CHECKED` | fails after 16 steps, 177,592 states | | 2 s | |
| `chi-fault-NO_TX_REACTIVATION` | fails after 19 steps, 679,698 states | | 8 s | |
| `chi-fault-NO_DRAIN_WAIT` | fails after 17 steps, 114,656 states | | 2 s | |

State counts are the same in every run, and check times depend on the load. In development, the model with 3 requests and rst_ni (without chi_rst_ni) reached the 2 GB limit after 219 s with 25 million states explored, 3 requests with chi_rst_ni and the tile operation took 294 s for 12,667,802 states, and a first form with 3 requests, both resets and credits in flight on every channel had explored 23 million states when it reached 300 s. They were cut down to the three configurations above. These figures come from the model's earlier form with a generation bit per entry.

### Counterexamples found during development

Both cases come from the model's earlier form, in which each entry had one generation bit, flipped at every allocation. They show that a tag can match again while an operation from before chi_rst_ni is still in the AMO unit. Without a bound on the time an operation spends there, no tag of bounded width is enough by itself, and they are the reason for the drain rule (decision 13).

#### 1. Generation bits cleared by chi_rst_ni

Run with the generation bits in the tracker's reset domain, so that chi_rst_ni cleared them with the rest of the tracker. Order: the partner sends a ReadNoSnp, which takes entry 0 (generation 1) and is issued to the AMO unit, where it stays. chi_rst_ni clears the tracker and the bit. The link comes up, a new ReadNoSnp takes entry 0 again (generation 1) and is issued behind the old operation. The old operation executes and its answer matches entry 0. Failed: "AMO answer from before the reset taken". The new request would return the value read by the old one, and its own answer would later be dropped.

#### 2. Entry freed and taken again without passing the AMO unit

Run with the bits kept over chi_rst_ni and every alias 3 request completed at once in the port, in a reuse configuration with one chi_rst_ni. Order: a ReadNoSnp takes entry 0 (generation 1) and is issued to the AMO unit, where it stays. chi_rst_ni clears the tracker. After the link comes up, a ReadNoSnp to alias 3 takes entry 0 (generation 0) and completes, which frees the entry, and a second ReadNoSnp takes entry 0 again (generation 1) and is issued behind the old operation, whose answer then matches. Failed: "AMO answer from before the reset taken". Cache maintenance requests, which also complete without the AMO unit, free their entries the same way.

With the drain rule both orders stop at the first REQ credit after chi_rst_ni, which waits until the old operation has left the AMO unit. The `NO_DRAIN_WAIT` trace is the same order with the one generation of the port, wrapped by a second chi_rst_ni, and its test above covers both cases.

### Decisions for the specification

The Camiguin-SYNC architecture, section CHI far-atomic completer port, and the AMBA CHI Architecture Specification, Issue F.b, leave these points open. The model takes them as stated, and so does the interface specification. The numbers are kept stable so that other documents can refer to them.

| number | decision |
|---|---|
| 1 | The port sends a REQ credit only while its receive link is in RUN, the slice is neither in reset nor zeroing its memory, and no CHI operation from before a chi_rst_ni is left in the AMO unit (decision 13). REQ credits sent and not yet returned never exceed the credit limit or the free tracker entries. An entry is busy from its REQ flit until its Comp or CompData is sent. |
| 2 | The port sends RXDAT credits in RUN up to their own limit, independently of the tracker, because every write data flit goes into the slot of the entry its DBID names. rst_ni does not stop them. |
| 3 | The port keeps the output order of section B14.6.3.4. It raises RXLINKACTIVEACK only while TXLINKACTIVEREQ is high, lowers RXLINKACTIVEACK only while TXLINKACTIVEREQ is low, raises TXLINKACTIVEREQ only while RXLINKACTIVEACK is low and lowers TXLINKACTIVEREQ only while RXLINKACTIVEACK is high. |
| 4 | The transmit link follows the receive link. The port raises TXLINKACTIVEREQ when its receive link enters ACTIVATE and lowers it when its receive link enters DEACTIVATE, whether or not responses are owed. It never starts a deactivation itself. |
| 5 | In transmit DEACTIVATE the port sends no protocol flit. It returns every TXRSP and TXDAT credit it holds by link flits, also credits that reach it after TXLINKACTIVEREQ fell. |
| 6 | A port with a busy entry raises TXLINKACTIVEREQ itself once both of its links are in STOP, and sends what it owes after the partner has brought both links to RUN. Decision 3 keeps it from doing so while its receive link is in DEACTIVATE. |
| 7 | Requests and write data that reach the port while its receive link is in DEACTIVATE are served as in RUN. The receive link leaves DEACTIVATE when every REQ and RXDAT credit is back and TXLINKACTIVEREQ is low. |
| 8 | A request takes the lowest-numbered free entry. DBIDResp is owed from allocation for every request with data and is sent once the transmit link is in RUN with a TXRSP credit. Responses of different entries have no order among themselves. |
| 9 | Only the oldest entry that has not passed the issue point may pass it, once its data is present. A younger entry with its data waits behind an older one without. |
| 10 | Comp or CompData is sent only after the entry's answer is in (or, for a request that does not execute, after it has passed the issue point), its DBIDResp has been sent and its data has been accepted, and it frees the entry. It is never combined with DBIDResp. |
| 11 | An entry takes an AMO answer only while it waits for one and the answer carries the port's current generation. Every other answer is dropped. |
| 12 | The port keeps one generation, 3 bits in the port and 1 bit in the model. Every reset of either kind advances it, it is reset only while rst_ni and chi_rst_ni are both low, and every operation carries it into the AMO unit. There are no generation bits per entry. |
| 13 | After chi_rst_ni the port sends no REQ credit until every CHI operation issued before that reset has left the AMO unit. The slice counts the CHI operations in the AMO unit, up when one enters and down when its answer leaves, on rst_ni with the AMO unit, and gives the port a level that is high while the count is zero. The port does not rely on a bound for the time an operation spends in the AMO unit, and without one no generation of bounded width can do this alone. With this rule the generation is a second check, and a stale answer never meets a new entry even when the generation has wrapped. (Cases 1 and 2) |
| 14 | rst_ni alone completes every entry whose operation has not executed with a non-data error, after its DBIDResp and its data, and that operation never reaches memory. An entry whose operation executed before the reset completes normally. rst_ni flushes the AMO unit and resets its count, so no operation outlives it. |
| 15 | A request that reaches the port while rst_ni is low or in the first 3 cycles after it rises, with a credit sent before rst_ni, is completed with a non-data error and never executed. A request that reaches the port later, during the zeroing, waits at the issue point until the zeroing has ended and then executes. |
| 16 | chi_rst_ni alone returns both link layers to STOP with no credit, clears the tracker, and lets CHI operations already in the AMO unit execute, dropping their answers. |
| 17 | The port issues to the AMO unit, and the tile sends operations, only while the slice is neither in reset nor zeroing. |
| 18 | A request that the port completes without touching memory (refused for alias 3, another slice or an unsupported opcode or size, and cache maintenance) never enters the AMO unit. It still takes an entry and passes the issue point in request order, and its completion is sent once it has passed. |

### Left out

- Credits in flight on the wires. A credit reaches its transmitter in the cycle it is sent, and outbound flits reach the partner in the cycle they are sent. The late credit of section B14.5.1.1 is modelled on the outbound side only, where the partner may still send credits after TXLINKACTIVEREQ falls.
- Protocol flits sent by the partner in DEACTIVATE. A flit still on the wire when the partner lowers TXLINKACTIVEREQ reaches the port in DEACTIVATE, which covers the port's side of that race.
- FLITPEND, SACTIVE as signals, and cycle timing. TXSACTIVE is taken as "some entry busy", and RXSACTIVE is not read. The drain level reaches the port in the step in which the last old operation leaves, where the hardware takes a cycle or two more.
- The issue register. An operation waits at the head of the issue order until the AMO unit takes it, so a refused request behind it waits too, where the port can complete it earlier.
- The issue point for entries hit by rst_ni. They complete as soon as their DBIDResp and data are done, without waiting for older entries to pass the issue point.
- Refused requests other than a ReadNoSnp to alias 3, and cache maintenance. Writes and atomics that are refused, which also take DBIDResp and data, and cache maintenance, which completes with OK, take the same path through the issue point.
- ReadReceipt, direct data and write transfers, DataSepResp, poison and DERR, Endian, wake modes, byte masks and sizes. Every operation is on one whole word.
- The AMO unit's pipeline, bypass and ECC, which the RTL tests cover.
- rst_ni with more than 2 requests, chi_rst_ni with 3 requests and the tile operation together, rst_ni and chi_rst_ni together with 3 requests, more than one deactivation, rst_ni pulse or tile operation, more than two chi_rst_ni pulses, and more than 3 entries or 2 REQ credits. A generation of 3 bits is not modelled, because the 1-bit generation wraps after two pulses and the drain rule does not depend on its width.
