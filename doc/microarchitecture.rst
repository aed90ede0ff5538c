=================================
Camiguin-SYNC microarchitecture
=================================

Camiguin-SYNC is a set of tile nodes on a 2D mesh. Every mesh node holds one
tile node, and some nodes also hold a home slice. A core talks to its own
tile node through the command page, and the tile node turns each command
into single-flit messages. The home slice that owns a lock, range domain,
sync word or barrier serializes the work on it. A lock handoff between
waiters goes from tile to tile and never passes the home, except the
handoff from a group of readers to the writer behind it. What is seen at the
ports is defined in the Camiguin-SYNC interface specification, and this
manual describes how the design produces it.

Units and placement
===================

One configuration struct (``cmg_cfg_t``) describes a build, and every
router, tile node and slice is one module for synthesis. Node coordinates,
tile ids and slice ids reach the instances as strap inputs rather than
parameters.

======================  =========  =================================================
unit                    instances  job
======================  =========  =================================================
cmg_tile_agent          per tile   front end, windows, NEXT registers, messages
cmg_axi_sub             per tile   AXI4 subordinate to the internal register bus
cmg_gate_ctl            per tile   wait_req/wait_ack handshake, wake, port freeze
cmg_agent_core          per tile   windows, NEXT registers, message build, IRQ
cmg_recovery            per tile   tile reset sequence
cmg_noc_ni              per node   injection and ejection per class, credits
cmg_noc_router          per node   five ports, XY routing, three virtual channels
cmg_slice               per slice  dispatch to the home units, response merge
cmg_qlock_home          per slice  1,024-entry 4-way lock table
cmg_range_home          per slice  4 domains of 32 held and 32 waiting ranges
cmg_amo_unit            per slice  16 KiB sync SRAM with SECDED, AMO pipeline
cmg_waiter              per slice  256 wait-on-address entries
cmg_barrier             per slice  64 barriers with sense reversal
cmg_chi_port_top        per slice  CHI completer port, link and port joined
cmg_chi_link            per slice  CHI link layer, credits, activation
cmg_chi_port            per slice  CHI request decode, tracker, responses
cmg_recovery_log        one        error log FIFO fed by a round-robin funnel
cmg_csr                 one        APB registers and per-slice counters
======================  =========  =================================================

A request whose message code has no unit is dropped at the slice. PURGE is
answered with PURGE_DONE once every home unit has finished with the tile, as
described under home units.

Tile node
---------

``cmg_tile_agent`` joins ``cmg_axi_sub``, ``cmg_gate_ctl`` and
``cmg_agent_core``. The front end converts AXI bursts into single-beat
register accesses on an internal register bus and keeps at most one read
outstanding toward the core. The core (split into ``cmg_agent_window``, with
its operand, result and page registers and read port in ``cmg_agent_regs``,
``cmg_agent_next``, ``cmg_agent_msg`` and ``cmg_recovery``) decodes each
access, checks launches, builds request flits and takes forwards and responses
from the NI. The NI must never stall a forward or response at the tile, so
every message the tile can receive has a window or NEXT register waiting for
it, and any message it sends in reply is generated later from that register.

=================  ========  ==========================================================
signal             dir       meaning
=================  ========  ==========================================================
reg_wr_*           front>    one write beat (word address, one-hot window, data, strobes)
reg_wr_done, _err  <core     one pulse per accepted write, the cycle after, in order
reg_rd_*           front>    one read beat, at most one outstanding
reg_rd_rsp_*       <core     read data, held back for a WAIT read on a PENDING window
wait_held          <core     a WAIT read is held and its data not yet returned
irq                <core     IRQ_STATUS & IRQ_ENABLE is not zero
=================  ========  ==========================================================

A write beat is decoded and, when it launches, queued in the cycle after its
W handshake, which the acquire budget needs. The front end therefore holds
each beat in a register of its own (a second register takes the next beat
while the core stalls), together with the one-hot window decoded from the
beat address, and the W data carries nothing else. Within that cycle the
core keeps the stall apart from the launch checks. A launch beat is held
only while the queue it may use is full, or, for LOCK_ACQ, while every free
NEXT register still owes its STAT or lease record, whatever the checks of
its data then decide. The checks compare the command with summaries that
the NEXT registers export from their flops (live, successor known, lock
word), so no signal goes from the window to the NEXT registers and back.
Every launch beat that may send a request writes a request queue entry, and
an entry whose launch sent nothing (a refusal with an error code) is dropped
at the queue head without reaching the NI. The acquire updates its NEXT
register after every other update, because the FREE register it takes
meets no send, forward or response in that cycle.

Home slice
----------

The slice's logic sits in the modules below, each of which is laid out on
its own, so ``cmg_slice`` holds only instances and wiring.

==================  ====================================================
module              job
==================  ====================================================
cmg_slice_dispatch  message-type decode and one input queue per unit
cmg_slice_local     PURGE_DONE once every unit has passed the PURGE
cmg_slice_merge     round-robin merge of the unit answers onto the NI
cmg_slice_events    OR of the unit events, registered for ``cmg_csr``
cmg_slice_errors    error records of the units, queued for the log
cmg_slice_amo_arb   AMO unit input shared by the mesh and the CHI port
==================  ====================================================

``cmg_slice_dispatch`` pushes a request into the queue of the unit that
serves its message type. The queue-lock queue holds four requests and the
others two. A message code with no unit goes to the ``cmg_slice_local``
queue, where it is dropped. A PURGE enters every unit queue in the same
cycle, so in each unit it follows every earlier request of the tile, and it
waits until all five queues have room. Each of the five units and the CHI
port drives only its own fields of the event struct, so ``cmg_slice_events``
ORs the six sources and registers the result, which reaches the register
block one cycle after the unit event. Error records from the slices reach
``cmg_recovery_log`` through a registered round-robin funnel, which drops a
record when the log is full and counts the drop.

Network
=======

Messages and classes
--------------------

Every message is one flit. There are three classes, each on its own virtual
channel with credit flow control. Requests go from tiles to homes, forwards
from homes to tiles, and responses from homes to tiles and from tile to tile
for handoff grants. Requests are consumed only by slices, forwards and
responses only by tile agents.

========  =============  =====  ==========  ===============  =================================
code      message        class  from, to    tag              payload
========  =============  =====  ==========  ===============  =================================
0         ACQ            req    tile, home  NEXT index       lock address, mode
1         REL            req    tile, home  NEXT index       lock address, poison, mode, has_succ
2         STAT           req    tile, home  NEXT index       lock address, wait cycles
3         AMO            req    tile, home  gen, window      AMO view
4         WAIT           req    tile, home  gen, window      AMO view (op LOAD, wake none)
5         WAKE_RETURN    req    tile, home  gen, window      AMO view (address and size of the wake)
6         RANGE_ITEM     req    tile, home  gen, window      range view, count = item number
7         RANGE_BEGIN    req    tile, home  gen, window      range view, count
8         RANGE_END      req    tile, home  gen, window      range view, domain
9         BARRIER        req    tile, home  gen, window      barrier view
10        PURGE          req    tile, home  none             none
11        ACTIVE         req    tile, home  NEXT index       lock address, poison, open, group size,
                                                             drain writer tile and NEXT index
16        FWD            fwd    home, tile  old TAIL index   successor tile and NEXT index,
                                                             succ_mode, link_only
17        COUNT          fwd    home, tile  leader index     group size, drain writer tile and
                                                             NEXT index
20        GRANT          rsp    any, tile   NEXT index       status OK, poison, handoff
21        REL_DONE       rsp    home, tile  NEXT index       status OK
22        NACK           rsp    home, tile  NEXT index       status OK
23        AMO_RSP        rsp    home, tile  gen, window      status, old value
24        WAIT_RSP       rsp    home, tile  gen, window      status
25        RANGE_RSP      rsp    home, tile  gen, window      status
26        BARRIER_RSP    rsp    home, tile  gen, window      status
27        PURGE_DONE     rsp    home, tile  none             status OK
28        ERR_RSP        rsp    home, tile  gen, window      status
29        ACTIVE_ACK     rsp    home, tile  NEXT index       status OK
========  =============  =====  ==========  ===============  =================================

A GRANT from the home has handoff 0 and one from a predecessor tile has
handoff 1. The home's grant of a drain writer (rule 7 below) also has
handoff 1, so that the writer reports its wait with STAT. Lock answers and
PURGE_DONE carry status OK, which no tile reads. The window tag is
{generation, window}, and the generation changes at every tile reset so
that answers to operations from before the reset are recognized and
dropped.

Flit format
-----------

The fields below are the package structs, most significant first. The
request flit is 177 bits, the forward flit 49 and the response flit 97. Bit
positions are within the flit.

=========  ======  ======================================================
bits       field   meaning
=========  ======  ======================================================
top 25     header  common to every class
+24:20     mtype   message code, table above
+19:17     dst.y   destination node y
+16:14     dst.x   destination node x
+13:8      src     source tile
+7:0       tag     {generation[3:0], window[3:0]}, or NEXT index in [2:0]
=========  ======  ======================================================

The header occupies bits [176:152] of a request, [48:24] of a forward and
[96:72] of a response, and the payload sits below it. The forward payload
is 24 bits wide so that COUNT can carry a 10-bit group size beside the
drain writer.

===================  ==========  ========================================
payload view         bits        field
===================  ==========  ========================================
lock (request)       [151:112]   lock address
lock (request)       [111]       poison
lock (request)       [110:79]    wait cycles (STAT)
lock (request)       [78]        mode, 1 = shared (ACQ, REL)
lock (request)       [77]        has_succ (REL of a reader)
lock (request)       [76]        open (ACTIVE)
lock (request)       [75:66]     group size (ACTIVE with open 0)
lock (request)       [65:60]     drain writer tile (ACTIVE with open 0)
lock (request)       [59:57]     drain writer NEXT index (ACTIVE with open 0)
AMO (request)        [151:135]   sync byte address
AMO (request)        [134:131]   opcode
AMO (request)        [130]       size, 1 = 64 bits
AMO (request)        [129:128]   wake mode
AMO (request)        [127:64]    operand (ARG0)
AMO (request)        [63:0]      compare value (ARG1)
range (request)      [151:147]   global domain
range (request)      [146:107]   base
range (request)      [106:74]    size, 33 bits
range (request)      [73:70]     item count
barrier (request)    [151:143]   global barrier id
barrier (request)    [142:136]   member count
forward              [23:18]     successor tile (FWD), drain writer tile (COUNT)
forward              [17:15]     successor NEXT index (FWD), drain writer NEXT
                                 index (COUNT)
forward              [14]        succ_mode, 1 = shared (FWD)
forward              [13]        link_only (FWD)
forward              [12:3]      group size (COUNT)
response             [71:68]     status code
response             [67]        poison
response             [66]        handoff
response             [65]        wake_one (WAIT_RSP)
response             [63:0]      data
===================  ==========  ========================================

Unused payload bits are zero. Between routers every class travels in the
request flit width (``cmg_link_t`` is valid, a 2-bit VC number and a
177-bit flit, 180 bits), and narrower classes are zero-extended. A buffer
stores only the fields of its own class, because forwards and responses are
much narrower than an AMO request.

Ordering and deadlock freedom
-----------------------------

The protocol relies on one ordering rule. Two messages of the same class from
one source endpoint to one destination endpoint arrive in the order they
were sent. One virtual channel per class, deterministic XY routing and FIFO
buffers give this, and nothing is assumed across classes. A tile agent always
sinks a forward or response on arrival. A home may stall its request input
while its forward or response output is full. With XY routing inside each
class and the class order request, forward, response, no cycle of waits can
form.

Router and NI
-------------

The router has five ports (0 local, 1 north toward y - 1, 2 east toward
x + 1, 3 south toward y + 1, 4 west toward x - 1). Each input port computes
the output port of an arriving flit ahead of the buffer write, correcting x
first and then y, and keeps one FIFO (``cmg_fifo``) per class. Each input
is a ``cmg_noc_input`` and each output a ``cmg_noc_output``, and both use the
arbiter ``cmg_noc_rr_arb``. A buffer head requests its
output only while that output holds a credit for its class. A round-robin
arbiter per input picks one class among the heads that request, and a
round-robin arbiter per output picks one input, so the allocator is
separable. The winning flit is written into the output register and reaches
the next router's input buffer on the following edge. A flit that is written
into an input buffer at edge n is written into the next router's input
buffer at edge n + 2 when it meets no contention, so a hop costs 2 cycles
and a path of h hops passes h + 1 routers in 2(h + 1) cycles.

The NI adds no cycle at zero load. Injection writes straight into the local
input buffer of the router, one class per cycle and only with a credit. At a
home node one NI serves the tile agent and the slice, which take turns per
class at injection. Forwards and responses are handed to the agent on
arrival, and requests to the slice, which may backpressure. A request that
reaches a node without a slice is dropped and its credit returned.

At zero load a flit whose injection handshake completes in cycle c is
presented at the destination endpoint in
cycle c + 2(h + 1), and in cycle c + 2 when source and destination share a
node.

Credit loop
-----------

Each output keeps one credit counter per class, initialized to the depth of
the next input buffer (``vc_depth``, 4 in both builds). The round trip of one
class on one link is 4 cycles:

=====  ================================================================
cycle  event
=====  ================================================================
t      the upstream output grants the flit, and its counter falls at the end of t
t+1    the flit is in the upstream output register, and is written into the downstream buffer at the end of t+1
t+2    the flit is allocated downstream and popped at the end of t+2
t+3    the downstream input drives its registered credit, and the upstream counter rises at the end of t+3
t+4    the returned credit can be used again
=====  ================================================================

A buffer of 4 entries therefore lets one class alone send a flit on a link
every cycle, and an elaboration check rejects a smaller ``vc_depth``. The
loops between a network interface and its router take 3 cycles.

Arbitration bound
-----------------

Allocation is separable, input first. Each input picks one of its classes
round-robin among the heads that hold a credit, and a pick that loses at its
output keeps its turn while it still requests. Each output then picks among
the five inputs round-robin. At most two other classes of the same input
take a turn before a given head, each turn lasts at most 5 cycles, and the
output then serves at most k - 1 other inputs, where k is the number of
inputs that XY routing lets reach it. A flit at the head of its class buffer
that holds a credit therefore waits at most 14 grants of its output at the
local output, 13 at the north and south outputs and 11 at the east and west
outputs. The bound counts a period in which the flit stays at the head with a
credit. If a flit of the same class from another input takes the last
credit, a new period starts. The tests noc_small_arbitration_1,
noc_small_arbitration_2 and noc_large_arbitration_1 measure the worst wait
against these bounds.

Latency budgets
===============

The targets are the customer's, with h the hop count. The budgets below
split them per unit, where "a handshake in cycle c" means valid and ready
are both high in cycle c.

Uncontended acquire, at most 4h + 12 cycles from the LOCK_ACQ W beat to a
readable grant:

=================================================================  ===============
step                                                               budget
=================================================================  ===============
tile agent, W beat handshake in cycle c to the ACQ injection       c + 2
network, injection to ejection valid at the home                   2(h + 1)
lock home, ejection valid in cycle f to the GRANT injection        f + 4
network, home to tile                                              2(h + 1)
tile agent, GRANT ejection in cycle g to RVALID of the held read   g + 2
total                                                              4h + 12
=================================================================  ===============

The home's 4 cycles assume an empty input queue and a finished clearing
sweep. The acquire budget has no slack, so every unit must meet its own
line exactly.

Handoff, at most 2h + 10 cycles from the holder's LOCK_REL W beat to wake_o
at the next waiter:

=================================================================  ===============
step                                                               budget
=================================================================  ===============
tile agent, LOCK_REL W beat in cycle c to the GRANT injection      c + 2
network, holder to waiter                                          2(h + 1)
tile agent, GRANT ejection in cycle g to wake_o rising             g + 2
total                                                              2h + 6
=================================================================  ===============

The handoff budget leaves 4 cycles to the target. The top-level tests
top_acquire_latency and top_handoff_latency measure both figures at the
ports.

The handoff budget also covers a writer's handoff to the first reader of a
group, because the writer sends its ACTIVE in the cycle after the GRANT. A
reader passes its grant on two cycles after the GRANT ejection, in the cycle
in which its own wake_o rises, so the next reader of the group wakes
2h' + 4 cycles after it, 6 cycles inside its bound.

The handoff from a reader group to its drain writer, with the group's
ACTIVE already taken, is at most 2(h1 + h2) + 12 cycles from the last
reader's LOCK_REL W beat to wake_o at the writer:

=================================================================  ===============
step                                                               budget
=================================================================  ===============
tile agent, LOCK_REL W beat in cycle c to the REL injection        c + 2
network, reader to home                                            2(h1 + 1)
lock home, ejection valid in cycle f to the GRANT injection        f + 4
network, home to writer                                            2(h2 + 1)
tile agent, GRANT ejection in cycle g to wake_o rising             g + 2
total                                                              2(h1 + h2) + 12
=================================================================  ===============

When the drain writer's ACQ reaches the home just ahead of the leader's
ACTIVE(open), the group size returns by COUNT, and the bound of
6hL + 2h2 + 22 cycles from the leader's LOCK_REL W beat splits as below. An
ACQ that reaches the home earlier gives an earlier COUNT, and a COUNT that
arrives before the leader releases is parked, so this is the longest case.
The ACTIVE(open) is ejected at the home in cycle f.

=================================================================  ===============
step                                                               budget
=================================================================  ===============
leader, LOCK_REL W beat in cycle c to the ACTIVE(open) injection   c + 3
network, leader to home                                            2(hL + 1)
lock home, writer's ACQ in cycle f - 1 to the COUNT injection      f + 3
network, home to leader                                            2(hL + 1)
leader, COUNT ejection in cycle g to the ACTIVE(k, W) injection    g + 2
network, leader to home                                            2(hL + 1)
lock home, ejection to the GRANT injection                         4
network, home to writer                                            2(h2 + 1)
tile agent, GRANT ejection to wake_o rising                        2
total                                                              6hL + 2h2 + 22
=================================================================  ===============

Neither budget leaves a cycle to its bound. The arrival times in the
Camiguin-SYNC interface specification, section Queue order, and the setups of
its reader-writer bounds follow from the lines of these budgets at zero load.

Queue-lock protocol
===================

A lock lives in two kinds of registers. The home keeps a lock entry with the
lock word, TAIL, a poisoned flag and the count of the reader group that
holds the lock. Each tile keeps 8 NEXT registers, one per lock that the tile
holds or waits for. A request is a writer's (exclusive) or a reader's
(shared), and ACQ(W), ACQ(R), REL(W) and REL(R) below name the mode.
Exclusive-only traffic leaves every reader field at its idle value and
exchanges the same messages as release 1.0.

===============  =====  ============================================================
state            where  contents
===============  =====  ============================================================
lock entry       home   fields in the table below
NEXT register    tile   state, mode, lock word, window, successor valid, successor
                        tile, index, mode and link-only flag, poison, parked COUNT
                        (valid, group size, drain writer tile and index), wait
                        counter, NACK backoff counter
===============  =====  ============================================================

Lock entry
----------

============  ====  ==========================================================
field         bits  contents
============  ====  ==========================================================
valid         1     the way holds a lock
word          37    lock word A[39:3], the tag
tail          10    valid, tile and NEXT index of the last request queued
tail_mode     1     TAIL is a reader
poisoned      1     poison mark for the home's own grants
count         11    c, signed count of the readers of the active group whose
                    REL the home has not yet taken
known_active  1     c holds the whole active group
drain         10    valid, tile and NEXT index of the writer behind the
                    active group
group_size    7     members of the waiting group at the tail whose REL the
                    home has not yet taken
leader        10    valid, tile and NEXT index of the writer ahead of the
                    waiting group
closures      7     reader groups closed by COUNT whose ACTIVE(k, W) the
                    home has not yet taken
============  ====  ==========================================================

A way is 96 bits. The active group is the reader group that holds the lock,
and a waiting group is a reader group whose leader has not yet granted it
or whose ACTIVE the home has not yet taken. The leader has its own valid
bit, because the group size can fall to 0 while the leader's ACTIVE(open) is
still on its way, and that ACTIVE must still be taken. The closure count
tells the releases of a closed group from those of the waiting group behind
it (rule 5 below).

DUP_LOCK counts every busy register state except RELEASING and ACTIVATING,
ABANDONED included, so a tile has at most one live register on a lock. A
tile's REL also reaches the home ahead of its next ACQ of the lock. The
group size and c therefore count at most one reader of each tile, 64 at the
large build. Every counted closure has its own writer still waiting behind
the closed group, so the closure count is at most 64 as well, and both
fields fit in 7 bits. COUNT and ACTIVE keep their 10-bit group size fields,
whose upper 3 bits are zero. c is kept at 10 bits plus sign, wider than the
range from -64 to 64 that it can reach.

Home actions
------------

The home acts on one request per cycle, in the order it accepts them. The
order of acceptance is the queue order.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - request and table state
     - action
   * - ACQ(W), lock present, TAIL a writer
     - FWD to TAIL naming the requester, TAIL = requester.
   * - ACQ(W), lock present and idle (kept poisoned)
     - GRANT with poison 1, TAIL = requester, poisoned flag cleared.
   * - ACQ(W), lock absent, a free way
     - Allocate the lowest free way with TAIL = requester, GRANT with poison 0.
   * - ACQ in either mode, lock absent, no free way, an idle way
     - Evict the lowest idle way, log ErrPoisonEvicted, then allocate it as a free way.
   * - ACQ in either mode, lock absent, set full
     - NACK.
   * - REL(W) from TAIL, poison 0
     - Free the way, REL_DONE.
   * - REL(W) from TAIL, poison 1
     - Keep the entry idle with poisoned 1, REL_DONE.
   * - REL(W) from anyone but TAIL, or lock absent
     - Drop it and change nothing.
   * - ACQ(R), ACQ(W) behind readers, REL(R), ACTIVE
     - Rules 1 to 7 below.
   * - STAT
     - Add to the counters, no answer.
   * - PURGE
     - Pass the marker on. The slice answers PURGE_DONE once the marker has left every unit queue.

A REL that does not come from TAIL has crossed a FWD to the releaser, so the
home drops it and the releaser hands the lock to the successor named in that
FWD. The home never grants on a writer's release. This departs from "Fast
and scalable lock methods for video coding on many-core architecture"
(Section 3), whose home, on a release from a core that is not TAIL,
acknowledges the core in TAIL. With a FWD still in flight to the releaser,
that grant skips the successor and can hand the lock to two tiles. Here a
releasing register ends on exactly one of REL_DONE or FWD. Because REL and a
later ACQ from the same register travel in the same class from the same
source to the same home, the REL is processed first, so a reused register
never meets a stale answer.

Requests that involve readers follow these rules. A direct grant from the
home carries the entry's poisoned flag.

1. ACQ(R) on an absent lock allocates a way as ACQ(W) does, and ACQ(R) on an
   idle entry takes it. Either way the home grants, with poison 1 from a
   kept entry, and sets c = 1, known_active and TAIL = R. A kept entry keeps
   its poisoned flag.
2. ACQ(R) when the entry is known active with no drain writer: c + 1, GRANT
   from the home, and a link-only FWD to TAIL if TAIL is a reader, then
   TAIL = R.
3. ACQ(R) when TAIL is a writer opens a waiting group: FWD to that writer,
   leader = that writer, group size 1, TAIL = R. ACQ(R) when TAIL is a
   reader of the waiting group joins it: FWD to TAIL, group size + 1,
   TAIL = R. ACQ(R) when TAIL is empty and a leader is recorded is granted
   by the home, group size + 1, TAIL = R, because a member of that group has
   released and the group therefore holds the lock.
4. ACQ(W) when TAIL is a writer gets the FWD of the table above. ACQ(W) when
   the entry is known active with no drain writer makes the requester the
   drain writer, with a link-only FWD to TAIL if TAIL is a reader. ACQ(W)
   with a leader recorded closes the waiting group: FWD to TAIL if TAIL is
   a reader, COUNT(group size, requester) to the leader, leader and group
   size cleared, closure count + 1. In every case TAIL = W.
5. REL(R) while known_active is clear, the closure count is 0 and a leader
   is recorded comes from the waiting group at the tail, whose ACTIVE(open)
   the home has not taken yet. It lowers the group size by one and leaves c
   as it is. Every other REL(R) lowers c by one. While known_active is clear
   the poisoned flag is set from the REL, because every member of a group
   was granted the flag of the writer ahead of it. If TAIL is the releaser,
   TAIL is emptied and the home answers REL_DONE. Otherwise it answers
   nothing. With has_succ 0 a FWD to the releaser is in flight and ends its
   register, and with has_succ 1 the register is already free.
6. ACTIVE(k, W): c + k, known_active set, drain = W, closure count - 1,
   poisoned flag from the ACTIVE. ACTIVE(open) from the recorded leader:
   c + group size, known_active set, leader and group size cleared,
   poisoned flag from the ACTIVE, ACTIVE_ACK. This also holds when the
   group size has fallen to 0, and rule 7 then runs at once. An ACTIVE(open)
   from any other register changes nothing and gets no answer, because a
   COUNT is on its way to its sender, which then sends ACTIVE(k, W).
7. Whenever known_active is set and c is zero after a request, known_active
   clears. A drain writer is then granted with handoff 1, the poisoned flag
   moves into that GRANT and the drain field is cleared. Otherwise an entry
   that is now idle is freed, or kept when it is poisoned.

An entry is idle when TAIL is empty, c = 0, known_active is clear, neither a
drain writer nor a leader is recorded and the closure count is 0. TAIL empty
alone does not mean that nobody holds the lock, because readers of the
active group may still hold it. Only an idle entry is freed or kept
poisoned, and only an idle way is evicted from a full set. A present entry
is idle only when it is poisoned. No REL(R) or ACTIVE of an idle entry is
still on its way, because until the home takes them c is above zero, a
leader is recorded or a closure is counted.

Only one group is active at a time, and a drain writer is granted only after
its group's count is known and has reached zero. Every REL(R) that reaches
the home before its group's ACTIVE therefore belongs to the group after the
last granted writer. While known_active is clear and a closure is counted,
that group is the oldest closed group, the only closed group that can hold
the lock, and its RELs drive c below zero until its ACTIVE(k, W) arrives.
Groups closed after it and a waiting group behind them have not been
granted, so none of their members can release. With no closure counted,
that group is the waiting group at the tail, and its RELs lower the group
size instead.

These relations therefore hold for every entry:

* The group size is the number of members of the waiting group whose REL
  the home has not taken.
* c is 0 while a leader is recorded, known_active is clear and the closure
  count is 0.
* c is negative only while a closure is counted, and never below -k of the
  oldest closed group.
* Once its group is known active, c equals the group's readers that have
  not released plus their RELs in flight.

A reader can release and join the waiting group again by rule 3's third case
any number of times while the leader's ACTIVE(open) is delayed, and neither
the group size nor c grows. A waiting group and a known-active group without
a drain writer never exist together.

Two cases send two messages for one request: rule 2 with a reader at TAIL
(GRANT to the requester and a link-only FWD) and rule 4 closing a waiting
group with a reader at TAIL (FWD and COUNT, both forwards). Both are pushed
in the cycle of the decision, the GRANT ahead of the link-only FWD and the
COUNT ahead of the FWD to the TAIL reader. Every other request sends at most
one message.

Rule 7 is tested only after a REL(R) and after an ACTIVE that the home
takes, because only these lower c or set known_active. An ACQ never
triggers it. The home does not read has_succ, since a REL(R) from a reader
that is not TAIL gets no answer with either value.

The acq_contended strobe marks every ACQ that s2 queues instead of granting
or NACKing it: an ACQ(W) on a present entry that is not idle, and an ACQ(R)
that opens or joins a waiting group (the first two cases of rule 3). The
rule 7 grant is the only grant of the home with handoff 1 and strobes
drain_grant, so the STAT samples come from exactly the grants that the home
did not make on accepting the ACQ.

NEXT register
-------------

A register takes its mode from LOCK_ACQ data[48]. Rows marked W or R apply
to that mode only.

==============  ==================================  ==================================================
state           event                               action and next state
==============  ==================================  ==================================================
FREE            LOCK_ACQ accepted                   send ACQ with the mode, WAITING
WAITING         GRANT                               window HOLDING with the grant's poison and mode,
                                                    HELD
WAITING         FWD                                 record successor, WAITING
WAITING         NACK                                BACKOFF for NACK_BACKOFF cycles
WAITING         tile reset                          ABANDONED
BACKOFF         counter reaches zero                resend ACQ, WAITING
BACKOFF         tile reset                          FREE
HELD            FWD                                 record successor, HELD
HELD (W)        LOCK_REL, successor known           GRANT (poison & ~clear) to successor, FREE or
                                                    ACTIVATING
HELD (W)        LOCK_REL, no successor              REL (poison & ~clear), RELEASING
HELD (R)        LOCK_REL                            REL with has_succ and the grant's poison, FREE
                                                    with a successor, RELEASING without
HELD            tile reset                          release as LOCK_REL, poison | policy for W
RELEASING       FWD                                 pass the lock on with the remembered poison,
                                                    FREE or ACTIVATING
RELEASING       REL_DONE                            FREE
ABANDONED       FWD                                 record successor, ABANDONED
ABANDONED       GRANT                               release at once, poison | policy for W
ABANDONED       NACK                                FREE
WAITING (W)     COUNT                               park group size and drain writer, WAITING
HELD (W)        COUNT                               park group size and drain writer, HELD
ABANDONED (W)   COUNT                               park group size and drain writer, ABANDONED
ACTIVATING      ACTIVE_ACK                          FREE
ACTIVATING      COUNT                               ACTIVE(k, W) with the remembered poison, FREE
==============  ==================================  ==================================================

A reader passes its grant only to a reader successor named by a FWD that is
not link-only, with the poison of its own grant. It passes it as soon as it
has both: on its GRANT, or on that FWD while HELD or RELEASING. A
RELEASING reader is freed by any FWD. A FWD naming a writer, and a
link-only FWD, only record that a successor exists, so that the reader's REL
carries has_succ 1. A reader never grants a writer.

A writer that gives the lock to a reader successor sends the GRANT and, in
the next cycle, an ACTIVE with the same poison flag. This applies from HELD
on LOCK_REL, from RELEASING on the FWD and from ABANDONED on its GRANT. With
a parked COUNT it sends ACTIVE(k, W) and is freed. Otherwise it sends
ACTIVE(open) and enters ACTIVATING, which ends on exactly one of ACTIVE_ACK
or COUNT. A COUNT always finds its writer with the reader successor
recorded, because the FWD naming that reader left the home earlier on the
same forward channel, so a COUNT never reaches a RELEASING register.

An abandoned register passes grants and releases under the same rules, and
only a writer adds the policy's poison. A tile reset leaves RELEASING and
ACTIVATING registers as they are, and neither counts for DUP_LOCK, because
both have already passed the lock on. A tile may acquire a lock again while
its register for that lock is RELEASING or ACTIVATING, and its new ACQ
reaches the home after that register's REL or ACTIVE. To keep that order, a
LOCK_ACQ beat is held while any NEXT register still has an ACTIVE or a
reader's REL to send, which never happens in exclusive-only traffic, and a
FREE register that still owes a GRANT, REL or ACTIVE is not taken. A reader
whose REL is still queued when a FWD arrives sends it all the same, because
the home counts every reader's release, and a writer in ACTIVATING whose
COUNT arrives before its ACTIVE(open) has left sends only ACTIVE(k, W).

Every other pair of state and message is an error and trips an assertion. A
link-only FWD never reaches a writer, and a COUNT never reaches a reader.
After a grant with handoff 1, the register sends one STAT with its wait
(cycles from ACQ sent to GRANT received) to the lock's home, off the handoff
path, and a FREE register whose STAT has not left yet is not reused.

The protocol was written as a Murphi model of the messages (3 tiles, 2
locks, a one-way set that forces NACKs, tile reset) before its RTL. The model
runs under make model, and the Camiguin-SYNC verification plan lists what it
checks.

Lock home pipeline
------------------

The lock table has ``lock_sets`` sets of ``lock_ways`` ways (256 x 4 in both
shipped builds, 16 x 2 at the reduced preset), indexed by the set hash of the
interface specification, and holds the full lock word as its tag. It is read
and written in one pipeline at one request per cycle:

=====  =====================================================================
stage  work
=====  =====================================================================
s0     accept the request from the slice queue, hash the set, read the table
s1     table data returns
s2     pick the set (stored, or bypassed from the two writes still in
       flight), match the ways, decide, write the set back, push the answers
=====  =====================================================================

The table returns the old row when a row is written at the read edge, so the
results of the two requests ahead on the same set are bypassed from
registers. The bypass registers hold the whole written set, reader fields
included, so a request on the same set sees c, known_active, the drain
writer, the leader, the group size and the closure count as the request
ahead left them.
Every accepted request reserves slots in the forward and response queues
until it leaves s2 (table below). The room flags, one per queue and
reservation size, are registered one cycle early so that the NI ready does
not reach the table read address. An answer pushed in s2 is presented to
the NI from the next cycle. A PURGE passes through the same queues as a
marker that is never sent, so it leaves only after every earlier answer of
the home.

Requests of both modes take the same three stages, so the home still
accepts one request per cycle and answers 4 cycles after the ejection, as in
release 1.0. In s2 the count update adds -1, +1, k or the group size to
c, -1 or +1 to the group size, and -1 or +1 to the closure count. A REL(R)
picks between c and the group size from known_active, the leader's valid
bit and a zero test of the closure count, all taken from the picked set.
Rule 7 compares c with the negated increment rather than testing the sum, so
the zero test does not wait for the adder.

Both messages of a two-message case are pushed in s2 in the same cycle, so
the forward queue takes two entries per cycle. The COUNT is placed in the
forward queue ahead of the FWD to the TAIL reader, because the drain
writer's wake in the crossing budget waits on the COUNT and nothing waits on
that FWD. The NI sends one class per cycle, so in rule 2 the forward output
is held for one cycle after the push, and the GRANT leaves first and keeps
its 4-cycle answer. The link-only FWD is then presented 5 cycles after the
ejection. A request reserves the most messages that its kind can push into
each queue, which keeps s2 from ever stalling and the bypass distances fixed:

============  =============  ==============
request       forward slots  response slots
============  =============  ==============
ACQ(W)        2              1
ACQ(R)        1              1
REL(W)        0              1
REL(R)        0              2
ACTIVE        0              2
STAT, PURGE   1              1
============  =============  ==============

REL(R) and ACTIVE reserve two responses because s2 decides their own answer
(REL_DONE, ACTIVE_ACK) and the rule 7 grant separately, although the entry
never lets both occur for one request. The pipeline model, whose requests
need not follow the protocol, pushes REL_DONE or ACTIVE_ACK ahead of the
grant when both occur. The forward queue is 10 entries deep and the response
queue stays at 6, so a stream of exclusive requests still finds room in
every cycle while the NI takes one flit per cycle from each queue. The
pipeline model reaches the same rate with both queues at 6 entries. A stream
of REL(R) or ACTIVE can be held for a cycle at times.

Exclusive-only traffic therefore keeps its release 1.0 timing while the
outputs are not held. Under backpressure the input stalls at a different
point than in release 1.0, because an ACQ(W) reserves two forward slots.

After rst_ni a sweep clears the table, writing one row in every bank per
cycle, which takes the smaller of the set count and 128 cycles (128 in the
shipped builds, 16 at the reduced preset). The slice holds queue-lock requests
in its input queue until the sweep ends, which INIT_STATUS bit 0 reports.

Model decisions
---------------

Both Murphi models take the reader-writer rules ahead of their RTL. The
points below were left open until a model had to settle them, and the rules
above follow the models.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - question
     - decision
   * - how a waiting group is recognised at the home
     - By the leader's valid bit, because the group size can be 0 once every member has released. The leader and the size are cleared when the group closes (COUNT sent) or when its ACTIVE(open) is taken.
   * - which count a REL(R) lowers
     - The group size when known_active is clear, the closure count is 0 and a leader is recorded, and c otherwise. A REL(R) of a closed group still waiting for its ACTIVE(k, W) must lower c, because lowering the size of a newer waiting group instead would keep the closing writer from ever being granted. Lowering the size for the waiting group's own RELs keeps the size from wrapping when a reader releases and rejoins many times while the ACTIVE(open) is delayed, which would make the home ignore that ACTIVE and leave the leader in ACTIVATING.
   * - what the closure count holds
     - The reader groups closed by COUNT whose ACTIVE(k, W) the home has not taken. Rule 4's closing case adds one and ACTIVE(k, W) takes one away. It is at most the writers queued on the lock, so 7 bits hold it at the large build, and an entry is idle only when it is 0.
   * - which messages each register state takes
     - WAITING takes GRANT, FWD, NACK and, for a writer, COUNT. HELD takes FWD and, for a writer, COUNT. RELEASING takes REL_DONE and FWD. ABANDONED takes GRANT, FWD, NACK and, for a writer, COUNT. ACTIVATING takes ACTIVE_ACK and COUNT. FREE and BACKOFF take nothing.
   * - what the FWD to a TAIL reader carries when a writer closes its group
     - It names the writer with link-only 0. A reader treats it as it treats a link-only FWD.
   * - which way an ACQ evicts from a full set
     - The lowest idle way. An entry that is not idle is never evicted, and the ACQ is NACKed.
   * - what sets and clears the entry's poisoned flag
     - ACTIVE sets it (an ignored ACTIVE(open) does not), and so do a REL(R) while the group is not known active and a REL(W) that keeps the entry. A home grant of a writer clears it.
   * - what a REL(W) from TAIL may find
     - An entry with no group (c = 0, known_active clear, no drain writer, no leader), which the message model asserts.
   * - how many output slots a request reserves at the home
     - The most messages its kind can push into each queue (the table under lock home pipeline), so s2 never stalls.
   * - what c holds
     - c is 0 while a leader is recorded, known_active is clear and the closure count is 0. It is negative only while a closure is counted, and never below -k of the oldest closed group. Once the group is known active, c equals the readers of the group that have not released plus their RELs in flight, which the message model checks as an invariant with c from -6 to 6.
   * - how the pipeline model decides on requests that the protocol never sends
     - It takes the first matching case. For ACQ(W): TAIL a writer (FWD to TAIL), a waiting group (rule 4 close), known active with no drain writer (rule 4 drain), TAIL a reader (FWD to it), otherwise a GRANT with the entry's poisoned flag, which is then cleared. For ACQ(R): TAIL a writer (rule 3 open), a waiting group (rule 3 join or home grant), known active (rule 2), TAIL a reader (FWD to it), otherwise rule 1. A REL(W) from TAIL on an entry that is not idle empties TAIL, takes the poisoned flag from the REL and keeps the entry. A REL or ACTIVE of a lock with no entry is dropped, and ACTIVE(k, W) replaces a recorded drain writer. For the requests that the protocol sends, these cases reduce to rules 1 to 7 and the idle rule.

Home units
==========

``cmg_slice`` places five home units behind its dispatch. Each unit takes
requests from its own input queue with a valid and ready handshake, and
offers answers to the response merge the same way. A unit that sends an
answer holds it until the merge takes it.

==============  ==================================  =============================
unit            requests taken                      answers
==============  ==================================  =============================
cmg_qlock_home  ACQ, REL, STAT, ACTIVE, PURGE       GRANT, REL_DONE, NACK,
                                                    ACTIVE_ACK, FWD, COUNT
cmg_range_home  RANGE_ITEM, RANGE_BEGIN,            RANGE_RSP
                RANGE_END, PURGE
cmg_amo_unit    AMO, WAIT, WAKE_RETURN, PURGE       AMO_RSP, WAIT_RSP (MISMATCH,
                                                    ECC)
cmg_waiter      operations from the AMO pipeline    WAIT_RSP (OK, FULL)
cmg_barrier     BARRIER, PURGE                      BARRIER_RSP
==============  ==================================  =============================

Common unit ports
-----------------

Every home unit has the ports below. The request and response flit types
are type parameters (``req_flit_t``, ``rsp_flit_t``), and the build comes
in as ``Cfg``.

============  ===  ===================  ===========================================
port          dir  type                 meaning
============  ===  ===================  ===========================================
clk_i         in   logic                clock
rst_ni        in   logic                subsystem reset, active low
slice_id_i    in   [SliceIdW-1:0]       slice number (strap)
node_i        in   cmg_node_t           node of the slice, source of every answer
req_valid_i   in   logic                a request is offered
req_ready_o   out  logic                the request is taken
req_i         in   req_flit_t           request flit
rsp_valid_o   out  logic                an answer is offered
rsp_ready_i   in   logic                the answer is taken
rsp_o         out  rsp_flit_t           answer flit, destination and tag filled in
purge_done_o  out  logic                one pulse per PURGE, see below
event_o       out  cmg_slice_event_t    counter strobes and wait samples
============  ===  ===================  ===========================================

The waiter unit has no request port. It is fed by the AMO unit instead.
Every answer carries the requester's tile as destination node
(``cmg_tile_node``), the slice's tile number (``cmg_node_tile`` of
``node_i``) as source, and the request's tag.

A PURGE enters every unit queue in the same cycle. A unit raises
``purge_done_o`` for one cycle once it has acted on the PURGE and every
answer it accepted before the PURGE has been taken by the merge. The slice
answers PURGE_DONE only after every unit has raised it, so PURGE_DONE never
overtakes an earlier answer to the same tile (responses from one source to
one destination arrive in order).

Each unit drives only its own fields of ``event_o`` and leaves the others
zero, and the slice ORs the five structs into a register. The fields are
one-cycle strobes, and a wait sample is valid for one cycle in its lane
(``WaitSrcQlock``, ``WaitSrcRange``, ``WaitSrcAddr``).

=============  ==============  ============================================
field          unit            strobe
=============  ==============  ============================================
acq            queue-lock      an ACQ accepted in either mode (granted or queued)
acq_contended  queue-lock      an ACQ not granted at once
acq_shared     queue-lock      an ACQ(R) accepted
drain_grant    queue-lock      a drain writer granted by rule 7
range_blocked  range home      a range group decided as waiting on arrival
amo            AMO unit        an AMO executed (answered OK or ECC)
wait_op        AMO unit        a WAIT executed (compared)
barrier        barrier         an episode released
wait_valid[0]  queue-lock      a STAT sample (wait of a handed-off lock)
wait_valid[1]  range home      a waiting range group granted, cycles from
                               its BEGIN decision to its grant decision
wait_valid[2]  waiter          a recorded waiter woken, cycles from its
                               record to its wake
=============  ==============  ============================================

Unit-specific ports
-------------------

====================  ===  ===================  =========================================
port                  dir  type                 meaning
====================  ===  ===================  =========================================
**cmg_qlock_home**
init_done_o           out  logic                the lock-table sweep has ended
err_valid_o, err_o    out  cmg_err_rec_t        error record, one cycle
**cmg_amo_unit**
csr_cfg_i             in   cmg_csr_cfg_t        ECC injection address, masks and arm bit
ecc_used_o            out  logic                the armed injection was applied
init_done_o           out  logic                the sync memory has been zeroed
wait_op_valid_o       out  logic                an operation for the waiter, one cycle
wait_op_o             out  cmg_wait_op_t        the operation
wait_room_i           in   logic                the waiter can take operations
err_valid_o, err_o    out  cmg_err_rec_t        error record, one cycle
**cmg_waiter**
wait_op_valid_i       in   logic                see the AMO unit
wait_op_i             in   cmg_wait_op_t
wait_room_o           out  logic
err_valid_o, err_o    out  cmg_err_rec_t        error record, one cycle
====================  ===  ===================  =========================================

The range home and the barrier unit log no errors.

AMO unit and waiter
-------------------

The AMO unit passes one ``cmg_wait_op_t`` per cycle at most to the waiter,
in pipeline order, with no backpressure:

* ``WaitOpRecord`` for a WAIT whose word equals the expected value. The waiter
  records it, or answers WAIT_RSP with FULL when no entry is free.
* ``WaitOpWake`` for an AMO that changed the value and has wake mode ONE or
  ALL, and for a WAKE_RETURN (mode ONE, with ``returned`` set). ``sync_addr``
  and ``size64`` are those of the AMO, so the bytes written are the word for
  64 bits and the half selected by address bit 2 for 32 bits.
* ``WaitOpPurge`` for a PURGE of ``tile``. The waiter drops every entry of the
  tile, including from the middle of a list. Answers to the tile that were
  already woken are still sent, before ``purge_done_o``, because the tile
  returns a wake-one as WAKE_RETURN and the next waiter must get it.

``wait_room_i`` is a registered output of the waiter. When it is high in a
cycle in which the AMO unit accepts a request, the waiter must be able to
take that request's operation and every operation still in the AMO
pipeline. The AMO unit accepts no request while ``wait_room_i`` is low, and
it holds at most ``WaiterSlack - 1`` (7) operations between its accept
stage and the waiter, so the waiter raises room only while it can absorb
``WaiterSlack`` (8) more operations.

A wake-one answer is a WAIT_RSP with status OK, ``wake_one`` set and a
``cmg_wake_info_t`` in its data (the waking AMO's ``sync_addr`` and
``size64``). A wake-all answer has ``wake_one`` clear. When a wake-one
reaches a tile whose window was dropped by a tile reset (the tag's
generation differs), the tile sends WAKE_RETURN with the AMO request view
(``sync_addr`` and ``size64`` from the wake info, opcode LOAD, wake mode
ONE) to the word's home, and the waiter wakes the next waiter. A WAKE_RETURN
that finds no waiter is dropped and logged as ErrWakeDropped, which the
waiter tells from an AMO's wake by the ``returned`` bit.

Slice ports
-----------

``cmg_slice`` takes the flit types ``req_flit_t``, ``fwd_flit_t`` and
``rsp_flit_t`` of the mesh and ``chi_req_flit_t``, ``chi_rsp_flit_t`` and
``chi_dat_flit_t`` of the CHI port as type parameters and ``Cfg`` as its
configuration.

=================================  ======  ===================  ==============================================
port                               dir     type                 meaning
=================================  ======  ===================  ==============================================
clk_i, rst_ni                      in      logic                clock and subsystem reset
slice_id_i                         in      [SliceIdW-1:0]       slice number (strap)
node_i                             in      cmg_node_t           node of the slice (strap)
csr_cfg_i                          in      cmg_csr_cfg_t        register settings, of which the slice uses
                                                                the ECC injection fields
req_valid_i, req_ready_o, req_i    in/out  req_flit_t           requests from the NI
fwd_valid_o, fwd_ready_i, fwd_o    out/in  fwd_flit_t           forwards to the NI
rsp_valid_o, rsp_ready_i, rsp_o    out/in  rsp_flit_t           responses to the NI
event_o                            out     cmg_slice_event_t    registered OR of the unit events
init_done_o                        out     logic                the lock-table sweep has ended (INIT_STATUS[0])
mem_init_done_o                    out     logic                the sync memory has been zeroed (INIT_STATUS[1])
ecc_used_o                         out     logic                the armed ECC injection was applied, so the
                                                                CSR block clears ECC_CTRL[31]
err_valid_o, err_ready_i, err_o    out/in  cmg_err_rec_t        error records toward the log funnel
err_drop_o                         out     [2:0]                error records dropped at the slice's own
                                                                queues in this cycle, added to
                                                                ERRLOG_STATUS[15:8]
chi_rst_ni                         in      logic                synchronized reset of the CHI port
chi_node_id_i                      in      [10:0]               node ID of the CHI port (strap)
chi_rx*, chi_tx*                   in/out  CHI flits and logic  the CHI pins of the slice, as listed in the
                                                                interface specification
=================================  ======  ===================  ==============================================

The slice takes the error records of four sources, the queue-lock home,
the AMO unit, the waiter and the CHI port. Each source has a queue of 4
records of its own, and the queue heads are merged round-robin toward the
log funnel. A record that meets a full queue is dropped and counted through
``err_drop_o``, never held. All four can drop in one cycle, so
``SliceDropW`` is 3 bits.

Range home
==========

``cmg_range_home`` serves the range domains of a slice, range_domains of
them (4 in the shipped builds, 2 at the reduced preset). Global domain d is
local domain d mod 4, and a build with fewer range domains selects the
domain's state by the low bits of the local domain, so at the reduced preset
local domains 2 and 3 share the state of domains 0 and 1. It has the common
unit ports and no others, and it logs no errors, because the leases of held
groups are timed in the tile agent. The waiting groups of each domain are
ordered by ``cmg_range_groups``, and the answers and purge markers leave
through the 4-entry queue of ``cmg_range_answers``.

The home is divided by pipeline stage into the modules below, which
``cmg_range_home`` connects. The module boundaries add no register, so the
cycle counts in this section hold across them. ``cmg_range_pkg`` holds the
entry states and the operation codes that the stages share.

=====================  ====================================================
module                 contents
=====================  ====================================================
``cmg_range_front``    input queue and register, request decode, wake pass
                       sequencer and stream stage
``cmg_range_compare``  compare stage 1
``cmg_range_entries``  entry banks and their domain views, purge counts,
                       compare stage 2 with the decision, and the events
``cmg_range_groups``   waiting groups of one domain in age order
``cmg_range_answers``  answer and purge marker queue
``cmg_range_count``    adder-tree count of the set bits of an entry vector
=====================  ====================================================

Storage
-------

An entry holds one range item, and every domain has its own bank of entries
in flops. The sizes come from the configuration struct:

===================  ==============  ================  =========================
field                small, large    reduced preset    meaning
===================  ==============  ================  =========================
range_domains        4               2                 domains per slice
range_entries        64              16                entries per domain
range_held_limit     32              8                 held entries per domain
range_open_limit     32              8                 collecting and waiting
                                                       entries per domain
range_slots          32              8                 group slots per domain
===================  ==============  ================  =========================

An elaboration check requires range_entries to be at least the sum of the
two limits, range_held_limit to be at least 8 (the largest group) and
range_slots to be at least range_open_limit. A second elaboration check
requires range_domains to be a power of two from 1 to 4.

==========  =====  ==========================================================
field       bits   contents
==========  =====  ==========================================================
state       2      free, collecting, waiting or held
tile        6      requesting tile
tag         8      tag of the window that added the item
base        40     first byte
last        40     last byte (base + size - 1), so that a 4 GiB item fits
visited     1      the group was decided to wait in the running wake pass
==========  =====  ==========================================================

Per domain there is also a held count, an open count (collecting and
waiting entries), the capacity block flag and a pass-pending flag. The held
count never exceeds range_held_limit and the open count never exceeds
range_open_limit, so an item that is stored always finds a free entry.

``cmg_range_groups`` keeps one slot per waiting group, range_slots per
domain, with the tile, the tag, the cycle of the BEGIN decision and a square
age matrix of one bit per pair of slots.
A slot is added when a new group is decided to wait, and its row and column
of the matrix are written so that every slot in use is older. The oldest
slot not yet taken by the running pass is found from the matrix in one
cycle.

Pipeline
--------

Requests pass a two-entry input queue, an input register, a stream stage
and the two compare stages. The queue drives ``req_ready_o`` from a
register and still takes one request per cycle.

=========  ==================================================================
stage      work
=========  ==================================================================
input      RANGE_ITEM is stored or discarded here. RANGE_BEGIN and
           RANGE_END look up their entries by tile and tag.
stream     issues the entries of one group, one per cycle, lowest first
compare 1  compares the item's bounds with the base and last of every entry
           of the domain, giving overlap, containment and other-tile vectors
compare 2  reduces the vectors with the entry states of that cycle, collects
           the conflict over the items of the group and decides on its last
           item
=========  ==================================================================

An item is stored in the lowest free entry as collecting when the open count
is below range_open_limit, and is otherwise discarded. Items are taken only
while the stream and compare stages are empty. RANGE_BEGIN gathers the
collecting entries of its tile and tag. When the count in the request is 0 or
differs from the number gathered, the group is freed in stage 2 and answered
FULL. RANGE_END gathers the held entries of its tile and tag and passes the
pipeline as one operation behind every group ahead of it.

Stage 2 reads the entry states in the cycle it decides, so a group always
sees the grants, releases and refusals of every operation ahead of it. The
held count is a register written by each decision and read by the next,
and two decisions are at least one cycle apart. Only the stream stage
stalls. An operation that answers enters stage 1 only when the 4-entry
answer queue has room for it and for every answer still in the compare
stages.

Decisions
---------

An item conflicts with an entry of another tile that overlaps it and is
held or waiting in an older group. A new group counts every waiting entry
as older. In a wake pass only the waiting entries already visited by that
pass count. An item contained in a held entry of its own tile conflicts
with nothing. The group fits when the held count plus its size is at most
range_held_limit and the capacity block is clear.

===========  ====  =============  ===========================================
compatible   fits  tile holds     outcome
===========  ====  =============  ===========================================
yes          yes   any            granted, entries become held, OK
yes          no    yes            entries freed, FULL, block set
yes          no    no             waits, block set
no           any   any            waits
===========  ====  =============  ===========================================

A new group that waits is added to the group table and raises
``range_blocked``. A group granted in a pass gives a wait sample of the
cycles from its BEGIN decision to its grant.

Wake pass
---------

A RANGE_END marks its domain pass-pending in stage 2. A pass starts when
the pipeline is empty, for the lowest pending domain first. It streams a
start marker that clears the capacity block and the visited flags in stage
2, and clears the taken flags of the group table. A pick register then
takes the oldest untaken waiting group, gathers its waiting entries and
loads them into the stream stage as soon as the previous group has issued
its last item, so groups follow each other with no bubble. The pass ends
when no untaken group is left and the pick register is empty.

No request is taken while a pass is pending or running. An END that reaches
the home during a pass therefore waits in the input register and starts
its own pass after the running one, which is the extra pass that the
interface specification asks for. A pass streams at most range_open_limit
waiting items, and every range request of the slice waits for it.

The capacity block is left as the pass leaves it. A new group that is
compatible and would fit by count still waits, or answers FULL, while the
block is set.

With the answer port ready and no other domain pending, a group of k items
that a pass grants is presented on ``rsp_valid_o`` in the following cycle,
counted from the cycle in which the END or PURGE is taken at
``req_i`` as cycle 0. n is the number of items of the older groups that the
pass visits first.

=========  ==============  ====================================================
event      grant cycle     path
=========  ==============  ====================================================
RANGE_END  11 + n + k      queue 1, input 2, stream 3, compare 4 and 5 (marks
                           the domain), pass start 6, pick 7, load 8, items
                           from 9, decision 2 cycles after the last item
PURGE      8 + n + k       queue 1, input 2 (frees and marks the domains),
                           pass start 3, then as for RANGE_END
=========  ==============  ====================================================

A pass of another domain that runs first adds 4 cycles when it visits no
group, and 5 plus its items otherwise. The unit tests range_wake_latency,
range_purge_wake and range_purge_wake_2 measure these cycles and fail past
them.

PURGE
-----

PURGE is taken when the pipeline is empty and the answer queue has room.
In one cycle it frees every entry of the tile in every domain, removes
its groups from the group tables and marks pass-pending every domain in
which it removed a held or a waiting entry. A removed waiting group can be
all that kept a younger group waiting, so it needs a pass just as a release
does. The PURGE then pushes a marker into the answer queue. The marker is
dropped when it reaches the head, and ``purge_done_o`` is raised in the next
cycle, so every answer accepted before the PURGE has been taken by the
merge. Because the PURGE waits for an empty pipeline, every group ahead of
it has been decided when its passes start.

Reset
-----

``rst_ni`` clears the entry states, counts, flags, group slots and the
answer queue. Base, last, tile and tag are not reset. A request in the first
cycle after reset is taken at once.

AMO pipeline
============

The AMO unit holds the sync memory of its slice, ``sync_words`` words of 64
data bits with 8 SECDED check bits each (2,048 in the shipped builds, 256 at
the reduced preset). The word index is taken from the low bits of the word
address, and the address bits above it are ignored. The data bits are placed
in row banks of fakeregfile_128x64 macros, 16 of them at 2,048 words. The
check bytes of eight words share one 64-bit row of two further macros and are
written through the macro write mask. A (72,64) Hsiao code protects each word.
Its H matrix is built by a function in ``cmg_amo_pkg``, and ``cmg_secded_enc``
and ``cmg_secded_dec`` are the encoder and decoder.

After rst_ni a sweep writes zero into one row of every bank per cycle, for
the smaller of the word count and 128 cycles, and ``init_done_o`` rises when
it ends. No request is taken before
then. AMO, WAIT, WAKE_RETURN and PURGE all pass through one pipeline at one
operation per cycle:

=====  =======  ==============================================================
stage  name     work
=====  =======  ==============================================================
s0     accept   take the request, read data and check rows, choose the bypass
s1     check    decode and correct, or take the word from the bypass
s2     execute  apply the operation, decide the write and the injection,
                push the answer, pass an operation to the waiter
s3     encode   compute the check bits and apply the injection masks
s4     write    write data and check byte
=====  =======  ==============================================================

The execute stage computes the new word, the old value and the changed and
equal flags in ``cmg_amo_alu``. WAIT is executed as a LOAD that writes nothing
unless a correction is pending, and its compare decides between MISMATCH and a
record in the waiter. WAKE_RETURN and PURGE do not touch the memory. They keep
their place in the pipeline, so the waiter sees every operation in the order
in which the memory saw it.

Bypass
------

A request whose word is in s2, s3 or s4, or was written in the cycle before,
takes the word from that stage instead of the RAM. The youngest source wins.
The last write is kept for one more cycle because the macro returns the old
row when a row is read at the edge at which it is written. Each source
carries the word as a later read would return it, together with its
corrected and uncorrectable flags.

Two operations on one word enter s0 at least two cycles apart, so the bypass
always comes from a register and never from the ALU output. A request that
finds its word in s1 is taken into a hold register and enters s0 in the next
cycle, and ``req_ready_o`` is low during that cycle. The ready therefore
depends on registers and ``wait_room_i`` only, and a stream on one word runs
at one operation per two cycles.

ECC handling
------------

A single-bit error is corrected in s1, and the operation completes normally.
Its result is written back with new check bits, also for LOAD and WAIT, and
an ErrEccCorrected record is logged. A double-bit error sets the
uncorrectable flag. The operation answers ECC, writes nothing, wakes nobody
and logs ErrEccFatal with the word address. The flag travels with the word
through the bypass, so a younger operation on the same word that would have
read the failed result also answers ECC and writes nothing.

Injection
---------

While ECC_CTRL[31] is set, the next operation that writes the word at
ECC_ADDR stores its data XOR the ECC_MASK bits and its check bits XOR
ECC_CTRL[7:0]. ``ecc_used_o`` is then high for one cycle, and the CSR block
clears the arm bit. The unit ignores the arm bit until it has been seen low,
so one arm is used once. The bypass must show a younger operation what a
read of the injected word would return. Because the code is linear, the
decoder applied to the flip mask alone gives that word relative to the data
written, and a second decoder on the mask registers it one cycle ahead.

Answers and room
----------------

Answers wait in a queue of 6 entries. The room flag is registered from the
number of queue entries and operations in s1 and s2, so the answer ready
never reaches the RAM read address. A PURGE leaves the queue as a marker
that is never sent, which raises ``purge_done_o`` once every earlier answer
has been taken.

Waiter
======

The waiter records WAITs whose word matched and answers them when a
value-changing AMO wakes them. It takes the operations of the AMO unit
without backpressure through an input queue of 16 entries, and handles one
per cycle in a match stage and a select stage.

Entries
-------

The table has ``waiter_entries`` entries in flops (256 in the shipped
builds, 32 at the reduced preset). Field widths below are those of the
shipped builds. The word field has log2(``sync_words``) bits and the next
pointer and fences log2(``waiter_entries``) bits, so a waiter keys on the
same word index as the sync memory and aliased addresses share their lists:

==========  =====  =============================================================
field       bits   meaning
==========  =====  =============================================================
listed      1      the entry waits on a list
pending     1      the entry has been woken and its answer is not yet sent
word        11     word address within the slice
lanes       2      bit 0 for bytes 3:0, bit 1 for bytes 7:4
tile, tag   6, 8   requester and tag of the answer
head, tail  1, 1   position in its list
next        8      next entry of the list, valid unless tail
fence       2 x 9  tail of each other list of the word at record time, and valid
stamp       32     cycle of the record, kept in ``cmg_ram_1r1w``
==========  =====  =============================================================

A free entry is chosen one cycle ahead by a priority tree
(``cmg_waiter_first``) over the entries that are neither listed nor
pending. A WAIT that finds no free entry answers
FULL through a queue of 16 entries.

Lists
-----

Each word has up to three lists, one per lanes value (low half, high half,
whole word), and each list is kept in arrival order. A record is appended at
the tail of its list. It also copies the tails of the other two lists of its
word into its fences, so that it knows which of their entries arrived before
it.

A fence stays valid while the entry it points to, or an older entry of that
list, is still waiting. When an entry leaves by a wake-one it is the head of
its list, and every fence pointing at it is cleared. When a purge unlinks an
entry, fences pointing at it move to its predecessor, or are cleared if it
was the head. A wake-all empties whole lists, and the fences of the word
toward those lists are cleared.

Selection
---------

A wake-one writes the bytes of its operation (both lanes for 64 bits, the
half given by address bit 2 for 32 bits) and must wake the oldest waiter
whose lanes overlap them. The match stage compares the word of every entry
and finds the head of each of the three lists in one-hot form, with its
index, next pointer, tail flag and fence flags. The select stage keeps the
heads of the lists that overlap the bytes written. A head with a valid fence
toward another of these lists is younger than that list's head and is
dropped, which leaves exactly one head. The chosen entry leaves its list,
and its successor becomes head.

A wake-all marks every overlapping entry of the word as woken in the match
stage.

Because a wake-one changes the lists in the select stage, an operation on
the same word that follows it directly is held in the input queue for one
cycle.

Answers
-------

A woken entry becomes pending. In ``cmg_waiter_answer`` a round-robin pick
over the pending entries, taking turns with the FULL queue, chooses one answer
per cycle into an output queue of 4 entries, and the entry is free again once
it is picked. The answer is a WAIT_RSP with status OK. A wake-one answer has
``wake_one`` set and carries a ``cmg_wake_info_t`` with the sync address and
size of the waking operation. A wake-all answer has ``wake_one`` clear. Every
answer also gives a wait sample in lane ``WaitSrcAddr`` of ``event_o``, the
cycles from the record to the pick.

``wait_room_o`` is registered. It is high while the input queue and the FULL
queue can both take ``WaiterSlack`` (8) more operations beyond those already
queued.

Waiter PURGE
------------

A PURGE stays in the match stage until it is done. Once the select stage is
empty it takes the set of listed entries of its tile and unlinks one per
cycle, lowest entry first (a second ``cmg_waiter_first``). The predecessor of
an entry is found by a one-hot match on the next pointers, and head, tail and
fences are repaired as described above. Answers already pending are not
dropped, including those to the purged tile. A wake-one among them comes back
from the tile as WAKE_RETURN, and dropping it here would lose the wake. The
PURGE leaves the output queue as a marker after every pending answer and every
FULL answer queued before it.

WAKE_RETURN
-----------

The AMO unit passes a WAKE_RETURN as a wake-one with ``returned`` set and the
sync address and size of the returned wake. It wakes the next overlapping
waiter exactly as an AMO would. When no waiter is left, the waiter logs an
ErrWakeDropped record with the returning tile and the sync address.

AMO unit and waiter rates
=========================

With the answer port always ready, the unit benches reach these rates:

==============================================  ===========================  ===============
case                                            result                       test
==============================================  ===========================  ===============
AMOs on distinct words                          400 accepted in 400 cycles   amo_throughput
AMOs on one word                                400 accepted in 798 cycles   amo_throughput
wake-all of 64 waiters                          64 answers in 64 cycles      waiter_rate
wake-one on 32 distinct words, back to back     32 answers in 32 cycles      waiter_rate
wake-one on one word, 16 back to back           16 answers in 31 cycles      waiter_rate
==============================================  ===========================  ===============

The worst setup path of the AMO unit alone runs from ``wait_room_i`` to
``req_ready_o``. The same path, a single gate between two ports, fails hold
when timed against the port budgets only. Inside the slice it starts at the
waiter's room flop, and it is left to hold repair in layout. The synthesis
figures of both units are in the README.

CHI completer port
==================

Every slice of both builds holds a CHI completer port, ``cmg_chi_port_top``,
which joins the two units ``cmg_chi_link`` and ``cmg_chi_port``. The port
feeds the slice's AMO unit through a round-robin arbiter at the unit's
input, next to the requests from the mesh, and the AMO unit returns the
answers of CHI operations to the port on an output of their own. What the
port does at its pins is defined in the Camiguin-SYNC interface
specification, section CHI far-atomic completer port.

=================  ============================================================
module             job
=================  ============================================================
cmg_chi_port_top   the link and the port, and the register of the port's error
                   record
cmg_chi_link       link layer of RXREQ, RXDAT, TXRSP and TXDAT: input and
                   output flit registers, L-credit counters, activation and
                   deactivation, link flits, FLITPEND and TXSACTIVE
cmg_chi_port       request decode, tracker with a data slot per entry, issue
                   in request order, answer intake, response and data flit
                   build, errors, the two resets
cmg_slice_amo_arb  round-robin choice between the mesh's AMO queue and the
                   port's request at the AMO unit's input, the skid register
                   behind the port's ready, and the count of CHI operations in
                   the AMO unit
cmg_slice          the ChiRefused records into the slice's error funnel
=================  ============================================================

The CHI units take their resets as described under port resets. ``cmg_chi_pkg`` holds the flit structs, the opcodes and the
tracker types. The flit structs reach ``cmg_top``, ``cmg_slice`` and both
units as type parameters, and ``cmg_top``, ``cmg_small`` and ``cmg_large``
carry the CHI pins of every slice as unpacked arrays indexed by the slice
number.

Link layer
----------

``cmg_chi_link`` registers every input flit and every output flit. A
protocol flit in the RXREQ or RXDAT input register goes to the port in the
next cycle, and a link flit is taken by the credit counter of its channel.
The port hands a TXRSP or TXDAT flit to the link with a valid and ready
handshake, and the ready depends only on the link state and the credit
count, both registered.

The receive link and the transmit link each have a state register. The
receive link is in STOP, RUN or DEACTIVATE, because the port acknowledges
an activation in the cycle after it sees it and so never rests in ACTIVATE.
The transmit link has all four states.

========  ==========  ========================================================
link      state       left when
========  ==========  ========================================================
receive   STOP        rxlinkactivereq is high and txlinkactivereq is high or
                      can rise (transmit link in STOP with rxlinkactiveack
                      low), to RUN, raising rxlinkactiveack
receive   RUN         rxlinkactivereq is low, to DEACTIVATE, and credits stop
receive   DEACTIVATE  both receive credit counts are zero and txlinkactivereq
                      is low, to STOP, lowering rxlinkactiveack
transmit  STOP        the receive link leaves STOP, or a response is owed with
                      rxlinkactiveack low, to ACTIVATE, raising
                      txlinkactivereq
transmit  ACTIVATE    txlinkactiveack is high, to RUN
transmit  RUN         the receive link is in DEACTIVATE, to DEACTIVATE,
                      lowering txlinkactivereq
transmit  DEACTIVATE  txlinkactiveack is low, to STOP
========  ==========  ========================================================

Four credit counters of 4 bits hold the credits on each channel. On the
receive side they count the credits given to the partner and not yet used by
a protocol flit or returned by a link flit. REQ credits are drawn from a
pool of tracker entries that the port offers with one ``req_credit_i`` pulse
per free entry, each entry once, and every entry after chi_rst_ni. A REQ credit
is sent, one per cycle, in receive RUN while the pool is not empty, the REQ
count is below 15 and ``req_hold_i`` is low. Each credit takes one entry
from the pool, and a ReqLCrdReturn link flit puts it back, so the pool and
the outstanding credits never exceed the free entries and every REQ flit
finds one. The port holds credits back with ``req_hold_i`` from the
subsystem reset until the zeroing has ended, and from chi_rst_ni until the
slice's AMO unit holds no CHI operation from before it (see port resets). A
DAT credit is sent whenever the DAT count is below 15 in receive RUN, so a
credit used by a flit at the pins in cycle d is given back with LCRDV high
in cycle d + 2. On the transmit side the counters hold the partner's
credits. In transmit DEACTIVATE the link sends a link flit on each channel
in every cycle in which it holds a credit there, and takes no flit from the
port.

The FLITPEND outputs are registered copies of txlinkactiveack, so they are
high in every cycle before a flit can be sent. TXSACTIVE is ``sactive_i``
registered, and the port drives ``sactive_i`` from its valid entries and the
request flit it is taking, so TXSACTIVE is high before the first response
and until after the last one.

========================================  =========  ==============================================
signal                                    dir        meaning
========================================  =========  ==============================================
req_valid_o, req_o                        link>port  a protocol REQ flit, one cycle after it was at
                                                     the pins, always taken
rx_dat_valid_o, rx_dat_o                  link>port  a protocol DAT flit, likewise always taken
req_credit_i                              port>link  one pulse per tracker entry offered for a REQ
                                                     credit
req_hold_i                                port>link  no REQ credit is sent while high
rsp_valid_i, rsp_ready_o, rsp_i           port>link  a TXRSP flit, at the pins in the cycle after
                                                     it is taken
tx_dat_valid_i, tx_dat_ready_o, tx_dat_i  port>link  a TXDAT flit, likewise
owed_i                                    port>link  the port owes flits, so the link activates the
                                                     transmit link again
sactive_i                                 port>link  the port has a transaction in progress
========================================  =========  ==============================================

The ready outputs depend on flops only. A REQ credit offered in cycle t can
raise LCRDV in cycle t + 2, and a TXRSP or TXDAT credit that arrives in
cycle t lets a flit reach the pins in cycle t + 3 at the earliest.

Tracker
-------

The tracker has ``Cfg.chi_entries`` entries, each with a data slot of 128
bits, all in flops. The small and large presets have 32 entries, and
``CmgCfgReduced``, at which the port is laid out, has 16. The entry index,
which is also the DBID, and the entry counts keep the widths of 32 entries
(``ChiTrackerEntries`` in ``cmg_chi_pkg``), so 32 is the largest size. At
either size the link keeps at most 15 REQ credits out, and never more than
the free entries. The slots are not a ``cmg_ram_1r1w``, because the issue
stage reads the slot of the order queue's head in the cycle after the slot
was written, and the registered read of the wrapper would add a cycle to
every operation. An entry holds:

====================================  ==============  =================================================
field                                 bits            meaning
====================================  ==============  =================================================
valid, killed                         1, 1            in use, and hit by rst_ni (completed with NDERR
                                                      without issue)
kind                                  4               decoded request class, which fixes its responses
refused, reason                       1, 3            refused at decode, and the reason for the log
op, size64, endian, wake              4, 1, 1, 2      the AMO unit operation, or none
addr                                  19              Addr[18:0]
opcode, size, order_rr, dodwt         7, 3, 1, 1      request fields kept for the responses and the log
srcid, txnid, returnnid, returntxnid  11, 12, 11, 12  identifiers of the responses
qos, tracetag, pgroupid               4, 1, 8         copied into the responses
flits_due, flits_seen                 2, 2            data flits expected and received
be                                    8               byte enables of the word, from the data
poisoned, cancelled                   1, 1            write data poisoned or cancelled
issued, early_owed, late_owed         1, 1, 3         passed the issue point, DBIDResp or ReadReceipt
                                                      not yet sent, completions not yet sent
====================================  ==============  =================================================

A slot holds the 16-byte half of the data flit that contains Addr, which
covers the 16 bytes of an AtomicCompare and the word of every other
request. An entry is free again once it has passed the issue point, its
data flits have all arrived and its last response flit has been taken by
the link. The lowest-numbered free entry is picked one cycle ahead by a
priority tree over the free entries, so allocation takes no search in the
decode cycle.

Four queues of entry indices keep the order of work. The order queue holds
every entry in request order until it passes the issue point. The early
queue holds the entries that owe a DBIDResp or ReadReceipt. The response
queue holds the entries that owe Comp, CompCMO or Persist, and the data
queue the entries that owe CompData or DataSepResp, together with the status
and the 64-bit value of the answer. Each queue has room for every entry, so
no push ever waits, and the AMO unit's answers never wait on the partner's
credits.

Request and data flow
---------------------

The decode stage classifies the request, checks opcode, Size, alignment,
alias and slice in that order, and writes the entry, the order queue and the
early queue in one cycle. A data flit is written into the slot of the entry
named by TxnID[4:0] in the cycle after it is registered. The same cycle
takes the half of the flit given by the entry's Addr[4], records BE and the
poison of the chunks the request uses, and counts the flit.

The issue stage looks at the head of the order queue. Once the head has all
its data flits, it leaves the queue. An entry that executes loads the issue
register with its AMO request, and it waits there while the slice's sync
memory is not yet zeroed. Every other entry (refused, killed, poisoned,
cancelled, a cache maintenance request, PrefetchTgt and PCrdReturn) pushes its completions at once with the status it already has.
The issue register is taken by the arbiter in cmg_slice, and the head can
leave in the cycle in which the register is taken, so the port issues one
operation per cycle.

The AMO request is built from the entry and its slot:

=======================  ==================  =========  ========================================
request                  op                  size64     operand and compare
=======================  ==================  =========  ========================================
AtomicStore, AtomicLoad  ADD, AND, XOR, OR,  Size 8     operand is the Size bytes at Addr, moved
                         SMAX, SMIN, UMAX,              to the low bits, and complemented for
                         UMIN                           CLR
AtomicSwap               SWAP                Size 8     as above
AtomicCompare            CAS                 Size 16    compare is the Size/2 bytes at Addr and
                                                        operand the swap half, each moved to the
                                                        low bits
ReadNoSnp                LOAD                1          none, wake none
WriteNoSnpPtl            STORE_MASKED        see below  operand is the word as it lies in its
                                                        lanes, byte_mask the enabled bytes of
                                                        the window
=======================  ==================  =========  ========================================

For a masked store the port sets size64 and address bit 2 so that they name
the halves of the word that hold an enabled byte (size64 when both do), and
the waiter then wakes on exactly those bytes. A masked store with no enabled
byte is issued with size64 set and writes nothing. The wake mode comes from
the alias for every executed request except ReadNoSnp.

An answer of the AMO unit arrives with its tag. The port drops it when the
generation differs from its own or the entry is not waiting for an answer,
and otherwise moves the entry's value into
the data queue (old value moved back to the lanes of Addr) or marks the
entry's Comp as due in the response queue. An answer that reports an
uncorrectable error gives RespErr DERR to a ReadNoSnp and NDERR to every
other operation, which did not complete. A killed entry that was issued and
has no answer yet completes when it is killed, because the AMO unit's reset
has lost the answer.

The transmit side builds one TXRSP and one TXDAT flit per cycle. TXRSP
takes the head of the early queue or of the response queue, and when both
wait it takes them in turn. TXDAT takes the head of the data queue, and a
request that owes two data flits sends them in consecutive cycles. The head
of the response or data queue waits while its entry still owes its DBIDResp
or ReadReceipt, which only a request without data that completes without
executing can meet.

Pipeline and bounds
-------------------

The AMO unit accepts a request in s0 and its answer to the port is in a
register in the cycle after s2, 3 cycles after the accept. With the issue
stage, the arbiter and the two flit registers of the link around it, the
port's path is as follows. Cycle r is the cycle in which the REQ flit is at
the pins and cycle d the one in which the last data flit is.

=====  ================================  ========================================
cycle  REQ flit                          data flit, or ReadNoSnp with d = r
=====  ================================  ========================================
r      RXREQ input register loaded
r + 1  decode, entry, order and early
       queue written
r + 2  TXRSP flit built into the output
       register
r + 3  DBIDResp or ReadReceipt at the
       pins
d                                        RXDAT input register loaded
d + 1                                    slot written, flit counted, poison
                                         checked
d + 2                                    order queue head leaves, issue register
                                         loaded
d + 3                                    arbiter grant, AMO unit s0
d + 4                                    AMO unit s1
d + 5                                    AMO unit s2, answer register loaded
d + 6                                    generation check, data or response queue
                                         written
d + 7                                    TXDAT or TXRSP flit built into the
                                         output register
d + 8                                    CompData or Comp at the pins
=====  ================================  ========================================

A ReadNoSnp has no data, so its head leaves in r + 2 and its CompData is at
the pins in r + 8. Both paths therefore take 3 and 8 cycles against the
bounds of 3 and 12. The 4 cycles of margin cover one lost turn at the
arbiter, the same-word hold of the AMO unit and one turn of TXRSP given to
an early response.

An AtomicLoad holds its entry from decode to the cycle in which its CompData
enters the output register, t + 10 cycles with a partner turnaround of t,
and its REQ credit is outstanding for up to t cycles before that. At t = 4 a
stream at one operation per cycle keeps about 14 entries and 5 credits in
use, inside the 15 credits and the 16 entries of the reduced preset. A write
stream is limited to one per 2 cycles by its two TXRSP flits.

Error records and strobes
-------------------------

The tracker raises its error record when a refused entry, or one with
poisoned write data, completes at the issue point. The record holds
Addr[18:0], the opcode and the reason. Such an entry completes only in a
cycle in which neither an answer of the AMO unit nor a drained entry takes
the one completion of the cycle, so the record's valid depends on
``chi_ans_i`` through the answer check. In the first layout of the port, at
32 entries, this path from the answer input to the record output missed
setup by 101.6 ps under the port budgets of the constraints.
``cmg_chi_port_top`` therefore registers the record, the valid on chi_rst_ni
and the fields loaded with it, and the record reaches the slice's error
queue one cycle after its completion. No response waits for it. The slice
logs it as ChiRefused with the port's slice, tile zero and the record's 30
bits in addr, as the interface specification lists them.

The response side strobes ``error_o`` for every request whose completion
carries DERR or NDERR, in the cycle after the link takes the last TXRSP
completion flit or the last TXDAT flit of the request, which is the cycle
in which that flit is at the pins. TXRSP and TXDAT can each finish such a
request in one cycle, and a single strobe would count the two as one. A
backlog count of ``ChiEntryCountW`` bits therefore keeps the errors not yet
strobed. In every cycle the strobe register is set while the backlog plus
the new errors is not zero, and the backlog takes that sum less one. The
second error of a cycle is strobed one cycle later, and each further cycle
with two errors delays the strobes behind it by one more. An assertion
checks that the backlog never exceeds the tracker entries.

The strobe is the sixth event source of the slice and drives only
``chi_err``. The slice's event register, the input register of ``cmg_csr``
and the counter itself add a cycle each, so CHI_ERR holds a request from the
third cycle after the cycle in which its completion is at the pins. The AMO
unit strobes ``chi_op`` in the cycle in which the answer leaves it, two
cycles before the completion can be at the pins, so CHI_OP holds the
request no later than the cycle after.

Port resets
-----------

The port and the slice's AMO path are two reset domains on one clock, and
either can be reset while the other runs. A flop cleared asynchronously by
one reset would change between clock edges and reach, through logic, flops
of the other domain in the same cycle, where each flop could take the old or
the new value. So no flop whose output crosses the boundary is cleared
between edges. For each slice ``cmg_top`` synchronizes both rst_ni and
chi_rst_ni on both edges with ``cmg_sync`` (``Cfg.reset_sync_stages``
stages, 2 in every preset), giving the levels ``run`` and ``chi_run``, which
fall at the second or third rising edge after their reset falls and rise
when the synchronized reset rises. These synchronizers and every flop of
the port, the AMO unit and ``cmg_slice_amo_arb`` have one asynchronous
reset, ``rst_ni || chi_rst_ni``, which is asserted only while both domains
are in reset. Each flop of the port is otherwise cleared synchronously
while ``chi_run`` is low, and each flop of the AMO unit and the arbiter while
``run`` is low. The port's chi_rst_ni input is ``chi_run && chi_rst_ni``, so
it falls with the pin, and it gates the port's control outputs (each LCRDV,
FLITPEND and FLITV, both LINKACTIVE outputs and TXSACTIVE). They fall at
once, as the interface specification requires, while the state behind them
changes only at clock edges. A reset must therefore stay low across three
rising edges to be seen.

The 3-bit generation and its edge detector are not cleared by either reset
alone. The generation advances in the first cycle in which
either synchronized reset is active after a cycle in which neither was, and
every request in the issue register carries it in its tag.

After chi_rst_ni the port holds REQ credits back until every CHI operation
that it issued before the reset has left the AMO unit. ``cmg_slice`` counts
the CHI operations inside the AMO unit in a register of ``ChiEntryCountW``
bits (6), far more than the unit's stages and hold register can take. The
count goes up in a cycle in which the arbiter takes the port's request and
down in a cycle in which ``chi_ans_valid_o`` is high, and both can happen in
one cycle. It is reset by rst_ni with the AMO unit, and chi_rst_ni does not
touch it. ``chi_amo_idle_i`` of the port is high while the count register is
zero. The port's drain flag is set by chi_rst_ni (its reset value is 1) and
cleared in the first cycle in which ``chi_amo_idle_i`` is high, and
``req_hold_i`` is high while it is set. The partner holds no REQ credit
after chi_rst_ni, so no new CHI operation can enter the AMO unit while the
flag is set, and the count then covers only operations from before the
reset. The generation check stays as a second check, and the drain keeps a
stale answer from every new entry even when the generation has wrapped.

The port sees the subsystem reset and the AMO unit's init_done through
two-stage synchronizers of its own (``cmg_sync``, on the joint reset),
because rst_ni falls asynchronously. The synchronized subsystem reset is
forced active while ``chi_run`` is low. While the synchronized
subsystem reset is active, every valid entry is marked killed in each
cycle, REQ credits stop, and the issue register is emptied. A killed entry
pushes its completions with NDERR when it reaches the issue point, or at
once if it was already issued. The first entry that arrives after the
synchronized reset has ended waits in the issue register until init_done is
seen high, with the later ones behind it, and REQ credits resume then. The
error records and counter strobes of killed entries are not produced.

The link flops keep the link up through rst_ni, because they are on the
port's own reset. The AMO unit runs on until ``run`` falls, and its inputs
from the mesh side, which rst_ni clears at once, can then feed it a request
made of old and new values. Such a request needs three edges to reach the
answer register, and by then the port's synchronized subsystem reset is
active and the port takes no answer, so only answers of requests issued
before the reset are taken, and every other issued entry completes as
killed. The clearing also empties the AMO unit and the count, so a drain
that a chi_rst_ni started ends with it.

Until ``chi_run`` falls after chi_rst_ni, the port runs on behind its gated
outputs. It can issue a request to the AMO unit in those cycles, which then
executes with its answer dropped, and a completion it sends is counted in
CHI_ERR although the partner never sees it. The clearing also empties the
error backlog of the response side. A request whose strobe still waits there
is not counted in CHI_ERR, although its completion has left the port.

CHI operations in the AMO unit
------------------------------

The AMO unit's request input is ``cmg_amo_in_t``. For a request from
the mesh, the slice fills it from the request flit, with the header fields
as in ``cmg_hdr_t`` and the operation fields as in the AMO request view. The
port fills it directly, and its request never travels as a flit.

=========  ====  ==============================  ================================
field      bits  from the mesh                   from the port
=========  ====  ==============================  ================================
source     1     0                               1
mtype      5     AMO, WAIT, WAKE_RETURN or       AMO
                 PURGE
src        6     requesting tile                 zero
tag        8     {generation[3:0], window[3:0]}  {generation[2:0], entry[4:0]}
sync_addr  17    sync byte address               Addr[16:0], bit 2 as above for a
                                                 masked store
op         4     opcode 0 to 10                  as in the table above, 11 for
                                                 STORE_MASKED
size64     1     size                            as above
wake       2     wake mode                       alias
endian     1     0                               Endian of an atomic, otherwise 0
byte_mask  8     zero                            enabled bytes of a masked store,
                                                 otherwise zero
operand    64    ARG0                            as above
compare    64    ARG1                            as above
=========  ====  ==============================  ================================

The struct is 181 bits. The tile agent refuses an AMO opcode above 10
with MISUSE, so STORE_MASKED reaches the AMO unit from the port only.

``cmg_amo_alu`` has STORE_MASKED, whose new word takes the operand's
bytes where byte_mask is set and the old bytes elsewhere, and whose changed
flag looks at the masked bytes only. It also has the Endian reversal.
For ADD, SMIN, SMAX, UMIN and UMAX with endian set, the corrected old value
and the operand are byte-reversed within the operation size before the
operation, and the new value is reversed back before it leaves the execute
stage for the encoder. The operand is reversed in s1, where it waits for the
word, so the execute stage adds only one reversal in front of the ALU and
one behind it. The bypass carries words as stored, and the old value
returned is never reversed.

An operation with source 1 does not enter the answer queue. Its answer is
registered from s2 onto ``chi_ans_valid_o`` and ``chi_ans_o`` (tag, an
uncorrectable flag and the 64-bit old value), which have no ready because
the port always takes them. It still counts toward the queue room while it
is in s1 and s2, which costs nothing at the rates above. Its ECC events are
logged as ChiEccCorrected and ChiEccFatal with the word's sync byte address
and tile zero, it strobes ``chi_op`` instead of ``amo`` in ``event_o`` in the
cycle in which its answer leaves, and its wakes reach the waiter as those of
a tile's AMO.

Connection in the slice
-----------------------

``cmg_slice_amo_arb`` offers the AMO unit either the head of the dispatch's
AMO queue, filled into ``cmg_amo_in_t`` as in the table above, or the
port's request. A source that is valid alone is offered to the unit.
When both are valid, a preference flop picks one, and after a cycle in which
both waited and the unit took one of them, the flop names the other, so the
loser goes first next time. The flop changes in no other cycle, and its
reset value gives the mesh the first turn. The port's ready is a flop of the arbiter, the inverse of a one-entry skid
register. A port request that the unit does not take in its cycle goes into
the skid register, which then stands for the port in the choice until the
unit takes it, and the port's ready is low meanwhile. The ready therefore
depends on no signal of the mesh side, which rst_ni clears asynchronously,
and a request that the unit takes at once passes with no added cycle, so the
rates and latencies stay those of a direct connection. An assertion checks that no source is
taken twice in a row while both wait. A PURGE from the mesh passes the
choice like any other request of the AMO queue, so it still follows every
earlier request of its tile.

The answers need no logic. Tile answers leave the AMO unit on its response
port to ``cmg_slice_merge``, and CHI answers go from ``chi_ans_valid_o`` and
``chi_ans_o`` straight to ``chi_ans_valid_i`` and ``chi_ans_i`` of the port,
with no register and no ready. The count of CHI operations that drives the
port's ``chi_amo_idle_i`` is described under port resets.

The port's registered record is the fourth source of ``cmg_slice_errors``,
after the queue-lock home, the AMO unit and the waiter, and its error strobe
is the sixth source of ``cmg_slice_events``, after the five units.
``cmg_csr`` counts ``chi_op`` and ``chi_err`` of each slice in CHI_OP and
CHI_ERR.

Barrier unit
============

``cmg_barrier`` holds ``Cfg.barriers`` barriers per slice (64 in both shipped
builds, 16 in the reduced preset). Barrier b of slice s keeps the global id
64s + b at every size, and the unit indexes its state with the low
log2(``Cfg.barriers``) bits of the id. At a preset with fewer barriers the
id bits above them are ignored, so ids that differ only there name one
barrier. Each barrier keeps the registers below, all cleared by rst_ni.

=========  ===================  ================================================
register   width per barrier    contents
=========  ===================  ================================================
arrived    tile count           bitmap of the tiles arrived in this episode
count      7                    number of bits set in the bitmap
members    7                    member count m, valid while count is not zero
sense      1                    flips at every release
row busy   2                    a queued episode still reads this tag row
=========  ===================  ================================================

The tag of every counted arrival except the last of its episode is written
to a tag RAM (``cmg_ram_1r1w``). A row holds one barrier and one sense value,
with a tag of 8 bits per tile, and an arrival writes its own tag through the
byte mask. The RAM therefore has 2 x ``Cfg.barriers`` rows of tile count x 8
bits.

============  ==========  =========  ================================
build         rows        row bits   placed as
============  ==========  =========  ================================
small         128         128        2 fakeregfile_128x64 macros
large         128         512        8 fakeregfile_128x64 macros
reduced       32          128        flops (4,096 bits)
============  ==========  =========  ================================

The unit has the common unit ports and no others. It takes BARRIER and
PURGE, answers with BARRIER_RSP and raises only the ``barrier`` field of
``event_o``.

Arrivals
--------

A request is registered when it is taken and decided in the next cycle.
The decide stage holds one request, which reads and writes the state of its
barrier in that cycle without forwarding. An arrival ends with MISUSE and is not
counted when the barrier holds arrivals with another m, or when the tile's
bit is already set. The tile agent refuses m = 0, m above the tile count
and barriers beyond the build, and the unit answers those with MISUSE too
if they reach it. Any other arrival is counted. An arrival that brings the
count to m completes the episode. The bitmap with the arriving tile, the
sense, and the tile and tag of the last arrival are placed in the episode
queue, the barrier is cleared and its sense flips, and ``event_o.barrier``
is asserted for one cycle.

Because the barrier is cleared in the cycle of its last arrival, an arrival
for the next episode always finds an empty bitmap and fixes m again, even
while the release engine is still answering the episode before. The tiles
of a released episode are kept only in the queue, and their tags stay in
the tag row of the old sense, which the next episode does not write.

An episode that has tags in the RAM marks its row busy when it is queued,
and the row is freed when its entry is popped. An arrival whose row is busy
(the episode two before on the same barrier still owes releases) is held in
the decide stage, and ``req_ready_o`` is low meanwhile. The hold ends when
the release engine pops that entry, which needs only ``rsp_ready_i``.
Requests behind the held arrival, PURGE included, wait for it, so requests
are still decided in the order they were taken.

Episode queue and release engine
--------------------------------

The episode queue has 4 entries. An entry is a released episode, a single
MISUSE answer (a bitmap of one tile) or a PURGE marker. Every taken request
adds at most one entry, so ``req_ready_o`` is low while the entries plus
the decide stage reach 4. The pop is left out of this sum to keep
``req_ready_o`` independent of ``rsp_ready_i``.

The release engine answers the head entry one tile per cycle, lowest tile
first, with BARRIER_RSP carrying the entry's status, the arrival's tag and
the sense bit in data bit 0. The answer is held in an output register until
the merge takes it. The last arrival's tag comes from the entry, and every
other tag is read from the tag RAM in the cycle the answer is loaded. The
RAM's read data then stands in for the tag bits of the output register. It
holds until the next read, and no read is issued while an answer waits, so
``rsp_o`` stays stable until taken. The path from the RAM output through the
tile select to ``rsp_o`` is a register-to-output path of the unit. The
entry is popped with its last answer. An episode of n tiles therefore leaves
in n cycles, and later arrivals go on being decided meanwhile.

With ``rsp_ready_i`` held high the unit reaches the figures below.

==================================================  ============
figure                                              value
==================================================  ============
requests taken                                      1 per cycle
releases sent                                       1 per cycle
answer to an arrival with m = 1, after its taking   3 cycles
==================================================  ============

Tile reset
----------

A PURGE clears the tile's bit in every barrier and lowers each count in one
cycle. A barrier that still holds arrivals keeps its m, and one left empty
takes m from its next arrival. A tag left in the RAM by a withdrawn arrival
is never read, because the tile's bit is no longer in the bitmap. Answers
already queued for the tile are still sent, and the tile drops them. The
PURGE marker reaches the head of the queue behind every earlier answer,
waits for the output register to empty, and ``purge_done_o`` follows one
cycle later.

Assertions
----------

=========================================  ===================================================
assertion                                  checked
=========================================  ===================================================
release lost or duplicated                 per barrier and tile, releases owed by counted
                                           arrivals less those sent equal the bitmap bit
release not owed                           every OK answer sent is owed to its tile
episode left unanswered                    no release is owed once the queue is empty
count and bitmap                           the count equals the bits set in the bitmap
queue overflow                             no entry is pushed into a full queue
answer held                                an offered answer, RAM tag included, stays
                                           unchanged until taken
answer outside the episode                 the engine answers only tiles of the head entry
tag overwritten                            no tag is written to a busy row or over a tag
                                           whose release is still queued
one episode per row                        no episode is queued on a busy row
tag read not owed                          every RAM read is of a queued, unsent tag of the
                                           head entry's row
stored tags unread                         an entry is popped only after all its RAM tags
                                           were read
read while waiting                         no RAM read while an answer waits
=========================================  ===================================================

Clock gating
============

``cmg_gate_ctl`` implements the handshake of the interface specification
with four flops (wait_req, wake, a delayed copy of wait_held, and a flag
that the released read's R beat is still owed). wait_req and wake are
registered outputs. The freeze signal to the front end is wait_ack_i itself,
combinationally, so that no READY or new VALID is presented in the first
cycle of wait_ack. The front end must keep an RVALID or BVALID that is
already high until its handshake, because a controller may raise wait_ack
after the held read has been answered.

Recovery
========

``cmg_recovery`` runs the tile reset sequence. When the synchronized tile
reset becomes active, the front end and windows are cleared, the window
generation advances, and the port is disabled. The recovery unit then
releases every HELD NEXT register, marks every WAITING register ABANDONED
and frees every register in BACKOFF, all in one cycle. A HELD writer
releases with poison under the poison policy, and a HELD reader with the
poison of its grant only. RELEASING and ACTIVATING registers are left to
finish. The unit waits until the releases have been sent, including the
ACTIVE that follows a writer's grant to a reader, sends PURGE to slices 0,
1 and so on in turn, and
enables the port again when every PURGE_DONE has arrived and the tile reset
has ended. NEXT registers, the NI and the router are reset only by rst_ni.

RAMs
====

RAMs sit behind ``cmg_ram_1r1w``, which maps arrays over 4,096 bits to
fakeregfile_128x64 macros (one read and one write port, 128 rows of 64 bits,
bit write mask) and keeps smaller arrays in flops. The wrapper can write one
row of every bank at once for the clearing sweeps.

==================  ============  ===================================  ======
array               size          mapping                              macros
==================  ============  ===================================  ======
lock table          256 x 384     2 row banks x 6 macros wide          12
sync memory data    2,048 x 64    16 row banks                         16
sync memory check   2,048 x 8     256 rows of 8 check bytes, masked    2
waiter stamps       256 x 32      2 row banks                          2
==================  ============  ===================================  ======

A lock-table way is 96 bits (the fields under lock entry), so a set of 4
ways is 384 bits and fills 6 macros exactly. One more bit in a way would
need a seventh macro column, 14 macros in all. Everything else is in flops.

The array sizes follow ``cmg_cfg_t``, and the wrapper chooses macros or
flops for each array by its size. At the reduced preset only the sync memory
data (256 x 64, 2 row banks) is in macros, and the lock table (16 x 192), the
check rows (32 rows of 8 check bytes) and the waiter stamps (32 x 32) are in
flops.

Resets
======

rst_ni is asserted asynchronously and released through ``cmg_rst_sync`` (2
stages). Every flop of control state has it, except in the CHI port, the AMO
unit and ``cmg_slice_amo_arb``. tile_rst_ni passes through
``cmg_sync`` (2 stages) on both edges and acts as a synchronous clear of the
tile's front end, windows, IRQ registers and gate outputs. An asynchronous
tile reset would corrupt the NEXT registers and network logic that keep
running. The CHI port and the slice's AMO path are cleared in the same way
by synchronized copies of chi_rst_ni and rst_ni, as described under port
resets. ARG0 and ARG1 are reset by both, because software can read them
and a launch can use them before any write. Data registers (RESULT, NEXT
register lock words and wait counters) have no reset because nothing reads
them before they are written.

Synthesis and layout
====================

Both flows run the stock OpenROAD flow for ASAP7 from the one config and SDC
in ``syn/orfs``, with Yosys ``read_slang`` and ``SYNTH_ARGS = -noabc``. The
clock is 2,350 ps, and every input and output port carries separate minimum
and maximum delays:

=================  ========  =====================================================
constraint         value     reason
=================  ========  =====================================================
maximum input      940 ps    the unit on the far side takes 40% of the period
maximum output     940 ps    as above, which leaves 20% for a path through the unit
minimum input      20 ps     below the fastest clock-to-Q of the fast-corner flops
minimum output     -35 ps    minus the largest hold time of the fast-corner flops
=================  ========  =====================================================

Each delay counts from the clock at a flop of the unit (``-reference_pin``),
because the flop on the far side sits on the same balanced clock tree. Timed
from the clock root, every input path would need hold buffers worth the
whole insertion delay at the slow corner, about 180 ps, and the flow stops at
its buffer limit. In the unit jobs a path that crosses units is timed
against these budgets on each side, and ``make sta`` times it whole.

Whole builds
------------

``make synth`` synthesizes one build (``SYNTH_TOP``, cmg_large unless set).
The units cmg_range_home, cmg_waiter, cmg_barrier, cmg_tile_agent,
cmg_noc_router, cmg_amo_unit, cmg_qlock_home, cmg_csr, cmg_recovery_log and
cmg_chi_port_top are synthesized as jobs of their own with the build's
preset, ``SYNTH_JOBS`` at a time (2 unless set). The job of the top holds
them as black boxes, so it contains the glue, the network interfaces, the
slice dispatch, the response merge, the error funnel, the slice's choice and
count at the AMO unit's input and the reset synchronizers. slang
gives identical instances one body and every module is kept, so each
distinct module and parameter set is mapped once. Mapping uses the flow's
ABC area script (``ABC_AREA = 1``), a single pass, because the speed script
had not finished cmg_waiter after 68 minutes. OpenSTA times every job at the
slow corner with an ideal clock and before placement, with the units of the
top's job left as black boxes. A path between the glue and a unit is
therefore timed on the unit's side only, and ``make sta`` (below) times it
whole. ``syn/synth_summary.py`` prints the cells of every module and of the
whole and the worst setup slack, and fails on a missing report section or a
line it cannot parse. ``syn/run_synth.sh <unit>`` runs the same config on
one unit, with small modules flattened into their parents, up to the
floorplan. The README gives the figures of the last run of each build.

Paths between units
-------------------

``make sta`` (``syn/sta_whole.sh``) links the netlists that ``make synth``
left for ``SYNTH_TOP``, the top's glue with every unit in its place, and
times the build with OpenSTA at the slow corner. It reads the same SDC, whose
clock and port delays then apply at the top's own ports only. A path crosses
units when it passes a port of a unit instance, because no job of ``make
synth`` times such a path whole. Every net at a unit port is followed from
its driver to its loads, and a load on the other side of a unit boundary
from the driver is passed by crossing paths only. Its slack is therefore the
worst of those paths, and the load with the least slack picks the worst
crossing path, which OpenSTA then traces in full. The script prints the
worst setup slack of the build and of the crossing paths, once with the port
delays and once between registers only (ports cut), each with its start, end
and the units it passes. It fails on a missing netlist, a link error, a line
it cannot parse or a missing section.

The output gate of the reset synchronizer drives every flop on rst_ni
(76,533 pins in cmg_small) without buffers until layout builds its tree,
which gives it several nanoseconds of delay. Its timing arcs are disabled,
since the unit jobs see the same reset as an ideal port.

``STA_NODES`` keeps the tile agents, routers and slices of the nodes listed
and leaves the units of the others as empty modules with the same ports, to
stay inside the script's memory limit (``STA_MEMORY_KB``, 8 GB by default).
The glue, cmg_csr and cmg_recovery_log stay whole. The README gives the
worst crossing paths of cmg_small, timed whole and around nodes 4 and 5.
Between registers, ``make sta SYNTH_TOP=cmg_small`` gives this worst crossing
slack at the ports of each unit:

================  ============  ============
unit              into          out of
================  ============  ============
cmg_tile_agent    +926.2 ps     +1,013.1 ps
cmg_noc_router    +846.1 ps     +1,492.6 ps
cmg_range_home    +841.2 ps     +599.8 ps
cmg_waiter        +850.2 ps     +666.2 ps
cmg_barrier       +583.9 ps     +868.6 ps
cmg_amo_unit      +869.1 ps     +618.9 ps
cmg_qlock_home    +867.8 ps     +583.9 ps
cmg_csr           +1,603.4 ps   +1,603.4 ps
cmg_recovery_log  +1,603.4 ps   +1,603.4 ps
================  ============  ============

A barrier answer whose tag comes from the tag RAM read data passes the
slice's response merge and the NI into the router in the same cycle. It is
one of the paths out of cmg_barrier, none of which has less than +868.6 ps.

Unit layouts
------------

``make pnr`` lays out the distinct units of the small build one after
another, each in ``build/pnr/<unit>`` (``PNR_UNIT`` picks some), to the
finished, routed and filled design. ``syn/orfs/pnr_sta.tcl`` then reads the
routed design with its extracted parasitics and times it at both corners
(WC and BC), and ``syn/orfs/pnr_report.py`` prints the cells, area, worst
setup and hold slack at each corner, router DRC violations and unrouted nets
of every unit. It fails on a missing report or line, and on a negative
slack, a DRC violation or an unrouted net. Both corners read the same
fakeregfile liberty, which has one corner only.

An ASAP7 layout of 60,000 cells needs about 18 GB of the 24 GB of a build
machine, and the detailed route of the whole router peaked at 14.7 GB. The
waiter and the range home, each far past 40,000 cells at full size,
therefore go at the reduced preset (``CmgCfgReduced``). So does the CHI port
(``cmg_chi_port_top``, link and port together), with 16 tracker entries,
because its layout at 32 entries (78,722 cells) did not fit in the machine's
memory. The router and the tile agent, at about 41,000 and 50,000 cells, go
whole, because a layout of their parts leaves the paths between them untimed
(cases 10 and 18 of the Camiguin-SYNC design review). With
``PNR_ROUTE_LOCK`` set to a file, ``run_pnr.sh`` runs to global route and
then holds a lock on that file through the detailed route and the steps
after it, so that layouts started side by side take the machine's memory for
their detailed routes one at a time.

================  ===========================================
unit              laid out as
================  ===========================================
cmg_csr           whole
cmg_recovery_log  whole
cmg_noc_ni        whole, without and with a slice
cmg_noc_router    whole
cmg_tile_agent    whole
cmg_slice         cmg_slice_dispatch, cmg_slice_events,
                  cmg_slice_local, cmg_slice_merge and
                  cmg_slice_errors, without the home units
cmg_amo_unit      whole
cmg_qlock_home    whole
cmg_barrier       whole
cmg_waiter        reduced preset
cmg_range_home    reduced preset
cmg_chi_port_top  reduced preset
================  ===========================================

The reset synchronizers of rst_ni and the tiles, the per-tile doorbell and
error-interrupt flops and the per-row configuration registers of cmg_top
(492 cells in all) are not laid out, because each belongs to one tile or one
row. Neither the chi_rst_ni synchronizer of each slice nor the logic of
cmg_slice itself (the choice and count at the AMO unit's input and the
ChiRefused record) is laid out. The large build is synthesized and timed
only.

The cells of a layout include the hold buffers of clock tree synthesis and
leave out fill, decap and tap cells. A unit with many ports on few cells is
placed at a lower utilization to give its pins enough perimeter
(``PNR_UTILIZATION_<unit>`` in the Makefile): cmg_noc_ni has 1,109 ports on
86 um2 of cells and is placed at 12%, and cmg_slice_events has 632 ports and
is placed at 30%. At the default 40% the pin placer stops on both.

The port delays count from the clock at a flop of the unit, not from the
clock root. Counted from the root, the first layout of cmg_csr (``make pnr
PNR_UNIT=cmg_csr``) stopped in clock
tree synthesis at the flow's buffer limit after 2,172 hold buffers, with a
worst hold slack of -177.8 ps left on inputs registered directly
(``event_q``). Counted from a flop, it needed 196 hold buffers.
