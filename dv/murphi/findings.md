# Queue-lock models

Two rumur (Murphi) models check the queue-lock protocol ahead of its RTL. The message model runs the whole protocol between three tiles and one home with network ordering only as strong as the network promises. The home pipeline model runs the lock table cycle by cycle and compares it with a serial execution of the same requests.

| target | what it runs | passes when |
|---|---|---|
| `make -C dv/murphi` (all) | both models with the project's rules | each run ends with "No error found" inside 300 s and every cover point is hit |
| `make -C dv/murphi reference` | message model with the reference design's release rule | rumur reports a protocol violation, whose trace is written to `dv/tests/cases/murphi/reference_rule_trace.txt` |
| `make -C dv/murphi faults` | pipeline model with one fault switch set at a time | each run fails on the serial comparison |
| `make -C dv/murphi clean` | removes `build/murphi` | |

The generated C is compiled with `cc -O2 -mcx16` and the checker runs on 2 threads with deadlock detection in the stuck mode. A missing tool, a compile error, a time-out or a run that finds no error where one is expected fails the target.

## Results

Measured from a clean build with `make -C dv/murphi` on the shared build machine, which took 3 min 50 s in all. Generating and compiling each verifier takes about 30 s of that.

| model | states | rules fired | check time |
|---|---|---|---|
| qlock_msg | 558,231 | 2,696,590 | 100 s |
| qlock_home_pipe | 648,470 | 4,964,600 | 97 s |
| qlock_msg, reference rule | fails after 7 steps | | 1 s |
| qlock_home_pipe, faults | each fails within 8 cycles | | under 1 s each |

State counts are the same in every run. Check times depend on the load of the machine and ranged from 63 s to 147 s for the message model.

## Message model (qlock_msg.m)

### Scope

| item | modelled as |
|---|---|
| tiles | 3, symmetric (scalarset) |
| NEXT registers | 2 per tile |
| locks | 2, both in the one set of a one-way table, so the second lock is NACKed while the first has an entry |
| home | one, serial, the rules of the design contract for ACQ and REL |
| network | one FIFO per (class, source, destination): request tile to home, forward home to tile, response home to tile and tile to tile. Any interleaving across classes and pairs is allowed |
| software | LOCK_ACQ into any FREE register with the DUP_LOCK refusal, LOCK_REL with or without clear-poison while HELD |
| NACK backoff | a BACKOFF register may resend its ACQ at any later step |
| tile reset | any tile at any step, applying the recovery sequence to both registers |
| recovery policy | release or poison, chosen at the start, both explored |
| bounds | 4 acquires in total, 2 tile resets in total |

Two NEXT registers per tile reach every case the protocol separates at one tile: a register reused while its REL is in flight, a RELEASING and a WAITING register on the same lock, and two locks at once. A tile with three busy registers is not reached.

Messages carry the lock as a check field (the hardware sends it only in ACQ and REL). Idle register fields and consumed message slots are undefined to keep the state count down.

### Properties

| property | form |
|---|---|
| mutual exclusion | invariant: at most one HELD register per lock over all tiles |
| exactly one token per lock | invariant: HELD registers, RELEASING registers whose REL has not been accepted, GRANT messages in flight and a free home entry (absent, or kept with empty TAIL) add up to 1 for each lock |
| FIFO grant order | the home records every accepted ACQ per lock, and every GRANT taken by a WAITING or ABANDONED register must name the oldest record |
| poison mark | a per-lock mark is set by a poison-policy recovery release, cleared by a clear-poison release and by eviction. Every GRANT taken must carry the mark, and a kept entry must hold it |
| TAIL consistency | invariant: a valid TAIL names a register that is busy on that lock |
| unexpected messages | every message a register state does not expect stops the run, and so does a channel overflow (4 requests per tile, 2 forwards per tile, 2 responses per channel). No channel bound was exceeded |
| deadlock freedom | stuck-mode deadlock detection, with one idle rule enabled only when every register is FREE and every channel is empty |
| progress | liveness: from every reachable state a state with all registers FREE and all channels empty can be reached, and in such a state no accepted ACQ is left ungranted |

Cover points, each of which must be reached: FWD ahead of GRANT, FWD overtaking REL, FWD to an ABANDONED register, GRANT passed on by an ABANDONED register under each policy, NACK freeing an ABANDONED register, NACK and resend after backoff, register reuse while its REL is in flight, REL dropped because TAIL is another register, REL dropped because the lock has no entry, kept poisoned entry granted, kept poisoned entry evicted, clear-poison release, and tile reset in HELD (each policy), BACKOFF, RELEASING and ABANDONED. A reset in WAITING is reached on the path to every ABANDONED cover.

### Left out

- PURGE and PURGE_DONE, and the port staying closed until PURGE_DONE. A reset tile may acquire again at once, which allows more behaviour than the hardware.
- STAT messages, counters and the wait counter.
- Window state, blocking WAIT reads and the clock-gate handshake.
- More than 4 acquires or 2 resets in one run, more than 2 locks, and tables with more than one way.
- Timing. NACK_BACKOFF is any delay, and the lease timer is not modelled.

## Home pipeline model (qlock_home_pipe.m)

### Pipeline shape

The home is modelled as three stages with no stall between them.

| stage | cycle | work |
|---|---|---|
| 0 | c | input queue head accepted, set read issued |
| 1 | c+1 | read data returned, merged with the write made at the read edge |
| 2 | c+2 | merged with the write of the request directly ahead, decide, write the set at the end of the cycle, push FWD or response |

The table is a one-read, one-write RAM that returns old data when a read meets a write to the same row at the same edge. Each table write stores the whole set, and one register keeps the last write (set and data) for the merges. A request accepted in cycle c misses exactly two writes: the one at the end of cycle c (merged as it leaves stage 1) and the one at the end of cycle c+1 (merged in stage 2). Writes are made for every request, including NACK and dropped REL, with the row unchanged.

| item | modelled as |
|---|---|
| table | 2 sets of 2 ways. Locks 0, 1 and 2 share set 0, so set 0 overflows, and lock 3 is in set 1 |
| requesters | 2, symmetric |
| requests | any ACQ or REL (with or without poison) from any requester on any lock, at most 4 per run, at most one per cycle into an input queue of 2 |
| sweep | 2 rows, one per cycle after reset. The table starts undefined, and requests wait in the input queue until the sweep has ended |
| outputs | forward and response queues of 3 entries, drained by a network ready input chosen each cycle. An entry can leave in the cycle it is written |
| stall | a request is accepted only while each output queue has room for it and every request already in flight, so stage 2 never stalls |

### Properties

| property | form |
|---|---|
| ownership and data | stage 2 asserts that its merged row equals the serial table's row, and that its output equals the serial output. After every cycle the table equals the serial table (invariant) |
| responses in order | outputs are pushed in request order and compared with the serial output at the push |
| mutual exclusion at the home | a home GRANT only while the lock's token is at home (set by REL_DONE, cleared by GRANT) |
| FIFO | a FWD goes to the last accepted requester of its lock and names the new one, and REL_DONE goes only to that requester |
| one entry per lock | invariant over the ways of a set |
| no lost or duplicated response | output overflow stops the run, and at quiescence the token state agrees with the table |
| no deadlock | stuck-mode deadlock detection, and liveness: the pipeline and outputs can always drain |
| uncleared rows | a request that reads a row before the sweep wrote it compares an undefined row and fails |

Cover points, each of which must be reached: each merge, FWD, NACK, dropped REL, kept poisoned entry granted, kept poisoned entry evicted, a request waiting for the sweep, and the input held by the outputs.

The fault switches remove the stage 1 merge, remove the stage 2 merge, or end the sweep one cycle early. Each must fail the run, which shows the comparison can see these faults.

### Left out

- The hash from lock address to slice and set, the 256-set by 4-way size and the 128-cycle length of the sweep.
- Way masks. A write carries the whole set, so a design that writes one way with a mask must merge per way.
- Counters, error records for ErrPoisonEvicted, and the STAT path.
- More than 4 requests in one run.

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
