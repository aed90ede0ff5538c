=================================
Camiguin-SYNC microarchitecture
=================================

Camiguin-SYNC is a set of tile nodes on a 2D mesh. Every mesh node holds one
tile node, and some nodes also hold a home slice. A core talks to its own
tile node through the command page, and the tile node turns each command
into single-flit messages. The home slice that owns a lock, range domain,
sync word or barrier serializes the work on it. A lock handoff between
waiters goes from tile to tile and never passes the home. What is seen at the
ports is defined in the Camiguin-SYNC interface specification, and this
manual describes how the design produces it.

Units and placement
===================

One configuration struct (``cmg_cfg_t``) describes a build, and every
router, tile node and slice is one module for synthesis. Node coordinates,
tile ids and slice ids reach the instances as strap inputs rather than
parameters.

======================  =========  =================================================  ===========
unit                    instances  job                                                this release
======================  =========  =================================================  ===========
cmg_tile_agent          per tile   front end, windows, NEXT registers, messages        built
cmg_axi_sub             per tile   AXI4 subordinate to the internal register bus      built
cmg_gate_ctl            per tile   wait_req/wait_ack handshake, wake, port freeze     built
cmg_agent_core          per tile   windows, NEXT registers, message build, IRQ        built
cmg_recovery            per tile   tile reset sequence                                built
cmg_noc_ni              per node   injection and ejection per class, credits          built
cmg_noc_router          per node   five ports, XY routing, three virtual channels     built
cmg_slice               per slice  dispatch to the home units, response merge         built
cmg_qlock_home          per slice  1,024-entry 4-way lock table                       built
cmg_range_home          per slice  4 domains of 32 held and 32 waiting ranges         not built
cmg_amo_unit            per slice  16 KiB sync SRAM with SECDED, AMO pipeline         not built
cmg_waiter              per slice  256 wait-on-address entries                        not built
cmg_barrier             per slice  64 barriers with sense reversal                    not built
cmg_recovery_log        one        error log FIFO fed by a round-robin funnel         built
cmg_csr                 one        APB registers and per-slice counters               built
======================  =========  =================================================  ===========

While a home unit is not built, the slice answers its requests itself. AMO,
WAIT, RANGE_BEGIN and BARRIER get ERR_RSP with status UNSUPPORTED and the
request's tag. RANGE_ITEM, RANGE_END and WAKE_RETURN are dropped. PURGE is
answered with PURGE_DONE once every earlier request of that tile has left the
slice's queues.

Tile node
---------

``cmg_tile_agent`` joins ``cmg_axi_sub``, ``cmg_gate_ctl`` and
``cmg_agent_core``. The front end converts AXI bursts into single-beat
register accesses on an internal register bus and keeps at most one read
outstanding toward the core. The core (split into window, NEXT register,
message and queue submodules) decodes each access, checks launches, builds
request flits and takes forwards and responses from the NI. The NI must never
stall a forward or response at the tile, so every message the tile can
receive has a window or NEXT register waiting for it, and any message it
sends in reply is generated later from that register.

=================  ========  ==========================================================
signal             dir       meaning
=================  ========  ==========================================================
reg_wr_*           front>    one write beat (word address, data, strobes)
reg_wr_done, _err  <core     one pulse per accepted write, the cycle after, in order
reg_rd_*           front>    one read beat, at most one outstanding
reg_rd_rsp_*       <core     read data, held back for a WAIT read on a PENDING window
wait_held          <core     a WAIT read is held and its data not yet returned
irq                <core     IRQ_STATUS & IRQ_ENABLE is not zero
=================  ========  ==========================================================

Home slice
----------

``cmg_slice`` dispatches requests by message type into one input queue per
unit and merges the units' forwards and responses onto the NI. A PURGE enters
every unit queue in the same cycle, so in each unit it follows every earlier
request of the tile. Error records from the slices reach ``cmg_recovery_log``
through a registered round-robin funnel, which drops a record when the log
is full and counts the drop.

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
0         ACQ            req    tile, home  NEXT index       lock address
1         REL            req    tile, home  NEXT index       lock address, poison
2         STAT           req    tile, home  NEXT index       lock address, wait cycles
3         AMO            req    tile, home  gen, window      AMO view
4         WAIT           req    tile, home  gen, window      AMO view (op LOAD, wake none)
5         WAKE_RETURN    req    tile, home  gen, window      AMO view (address and size of the wake)
6         RANGE_ITEM     req    tile, home  gen, window      range view, count = item number
7         RANGE_BEGIN    req    tile, home  gen, window      range view, count
8         RANGE_END      req    tile, home  gen, window      range view, domain
9         BARRIER        req    tile, home  gen, window      barrier view
10        PURGE          req    tile, home  none             none
16        FWD            fwd    home, tile  old TAIL index   successor tile and NEXT index
20        GRANT          rsp    any, tile   NEXT index       poison, handoff
21        REL_DONE       rsp    home, tile  NEXT index       none
22        NACK           rsp    home, tile  NEXT index       none
23        AMO_RSP        rsp    home, tile  gen, window      status, old value
24        WAIT_RSP       rsp    home, tile  gen, window      status
25        RANGE_RSP      rsp    home, tile  gen, window      status
26        BARRIER_RSP    rsp    home, tile  gen, window      status
27        PURGE_DONE     rsp    home, tile  none             none
28        ERR_RSP        rsp    home, tile  gen, window      status
========  =============  =====  ==========  ===============  =================================

A GRANT from the home has handoff 0 and one from a predecessor tile has
handoff 1. The window tag is {generation, window}, and the generation
changes at every tile reset so that answers to operations from before the
reset are recognized and dropped.

Flit format
-----------

The fields below are the package structs, most significant first. The
request flit is 177 bits, the forward flit 41 and the response flit 97. Bit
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

The header occupies bits [176:152] of a request, [40:16] of a forward and
[96:72] of a response, and the payload sits below it.

===================  ==========  ========================================
payload view         bits        field
===================  ==========  ========================================
lock (request)       [151:112]   lock address
lock (request)       [111]       poison
lock (request)       [110:79]    wait cycles (STAT)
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
forward              [15:10]     successor tile
forward              [9:7]       successor NEXT index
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
first and then y, and keeps one FIFO per class. A buffer head requests its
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

The zero-load figure at the endpoints is exact: a flit whose injection
handshake completes in cycle c is presented at the destination endpoint in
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
credit, a new period starts. The noc_small_arbitration and
noc_large_arbitration tests measure the worst wait against these bounds.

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

The handoff budget leaves 4 cycles to the target. Neither figure has been
measured yet. The top-level tests top_acquire_latency and
top_handoff_latency measure them.

Queue-lock protocol
===================

A lock lives in two kinds of registers. The home keeps a lock entry with the
lock word, TAIL and a poisoned flag. Each tile keeps 8 NEXT registers, one
per lock that the tile holds or waits for.

===============  =====  ============================================================
state            where  contents
===============  =====  ============================================================
lock entry       home   valid, lock word A[39:3], TAIL valid, TAIL tile and NEXT
                        index, poisoned
NEXT register    tile   state, lock word, window, successor valid, successor tile
                        and index, poison, wait counter, NACK backoff counter
===============  =====  ============================================================

Home actions
------------

The home acts on one request per cycle, in the order it accepts them. The
order of acceptance is the queue order.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - request and table state
     - action
   * - ACQ, lock present, TAIL valid
     - FWD to TAIL naming the requester, TAIL = requester.
   * - ACQ, lock present, TAIL empty (kept poisoned)
     - GRANT with poison 1, TAIL = requester, poisoned flag cleared.
   * - ACQ, lock absent, a free way
     - Allocate the lowest free way with TAIL = requester, GRANT with poison 0.
   * - ACQ, lock absent, no free way, a way poisoned with TAIL empty
     - Evict the lowest such way, log ErrPoisonEvicted, then allocate it as a free way.
   * - ACQ, lock absent, set full
     - NACK.
   * - REL from TAIL, poison 0
     - Free the way, REL_DONE.
   * - REL from TAIL, poison 1
     - Keep the entry with TAIL empty and poisoned 1, REL_DONE.
   * - REL from anyone but TAIL, or lock absent
     - Drop it and change nothing.
   * - STAT
     - Add to the counters, no answer.
   * - PURGE
     - Pass the marker on. The slice answers PURGE_DONE once the marker has left every unit queue.

A REL that does not come from TAIL has crossed a FWD to the releaser, so the
home drops it and the releaser hands the lock to the successor named in that
FWD. The home never grants on a release. This departs from "Fast and
scalable lock methods for video coding on many-core architecture" (Section
3), whose home, on a release from a core that is not TAIL, acknowledges the
core in TAIL. With a FWD still in flight to the releaser, that grant skips
the successor and can hand the lock to two tiles. Here a releasing register
ends on exactly one of REL_DONE or FWD. Because REL and a later ACQ from the
same register travel in the same class from the same source to the same
home, the REL is processed first, so a reused register never meets a stale
answer.

NEXT register
-------------

============  ==================================  ==================================================
state         event                               action and next state
============  ==================================  ==================================================
FREE          LOCK_ACQ accepted                   send ACQ, WAITING
WAITING       GRANT                               window HOLDING with the grant's poison, HELD
WAITING       FWD                                 record successor, WAITING
WAITING       NACK                                BACKOFF for NACK_BACKOFF cycles
WAITING       tile reset                          ABANDONED
BACKOFF       counter reaches zero                resend ACQ, WAITING
BACKOFF       tile reset                          FREE
HELD          FWD                                 record successor, HELD
HELD          LOCK_REL, successor known           GRANT (poison & ~clear) to successor, FREE
HELD          LOCK_REL, no successor              REL (poison & ~clear), RELEASING
HELD          tile reset                          release as LOCK_REL, poison | policy
RELEASING     FWD                                 GRANT with the remembered poison, FREE
RELEASING     REL_DONE                            FREE
ABANDONED     FWD                                 record successor, ABANDONED
ABANDONED     GRANT                               release at once, poison | policy
ABANDONED     NACK                                FREE
============  ==================================  ==================================================

Every other pair of state and message is an error and trips an assertion. A
tile may acquire a lock again while its register for that lock is RELEASING,
and its new ACQ reaches the home after the REL. After a grant passed on by a
predecessor, the register sends one STAT with its wait (cycles from ACQ sent
to GRANT received) to the lock's home, off the handoff path, and a FREE
register whose STAT has not left yet is not reused.

The protocol was written as a Murphi model of the messages (3 tiles, 2
locks, a one-way set that forces NACKs, tile reset) before its RTL. The model
runs under make model, and the Camiguin-SYNC verification plan lists what it
checks.

Lock home pipeline
------------------

The lock table has 256 sets of 4 ways, indexed by the set hash of the
interface specification, and holds the full lock word as its tag. It is read
and written in one pipeline at one request per cycle:

=====  =====================================================================
stage  work
=====  =====================================================================
s0     accept the request from the slice queue, hash the set, read the table
s1     table data returns
s2     pick the set (stored, or bypassed from the two writes still in
       flight), match the ways, decide, write the set back, push the answer
=====  =====================================================================

The table returns the old row when a row is written at the read edge, so the
results of the two requests ahead on the same set are bypassed from
registers. Every accepted request reserves a slot in the forward and
response queues until it leaves s2, and the room flag is registered one cycle
early so that the NI ready does not reach the table read address. An
answer pushed in s2 is presented to the NI from the next cycle. A PURGE
passes through the same queues as a marker that is never sent, so it leaves
only after every earlier answer of the home.

After rst_ni a sweep clears the table, writing one row in every bank per
cycle (128 cycles). The slice holds queue-lock requests in its input queue
until the sweep ends, which INIT_STATUS bit 0 reports.

Home units
==========

``cmg_slice`` places five home units behind its dispatch. Each unit takes
requests from its own input queue with a valid and ready handshake, and
offers answers to the response merge the same way. A unit that sends an
answer holds it until the merge takes it.

==============  ==================================  =============================
unit            requests taken                      answers
==============  ==================================  =============================
cmg_qlock_home  ACQ, REL, STAT, PURGE               GRANT, REL_DONE, NACK, FWD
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
acq            queue-lock      an ACQ accepted (granted or forwarded)
acq_contended  queue-lock      an ACQ forwarded to a tail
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

* ``WaitOpRecord`` for a WAIT whose word equals the expected value. The
  waiter records it, or answers WAIT_RSP with FULL when no entry is free.
* ``WaitOpWake`` for an AMO that changed the value and has wake mode ONE or
  ALL, and for a WAKE_RETURN (mode ONE, with ``returned`` set). ``sync_addr`` and ``size64`` are
  those of the AMO, so the bytes written are the word for 64 bits and the
  half selected by address bit 2 for 32 bits.
* ``WaitOpPurge`` for a PURGE of ``tile``. The waiter drops every entry of
  the tile, including from the middle of a list.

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

Beyond the ports it had with the queue-lock home alone, ``cmg_slice`` has:

===============  ===  =====  ==============================================
port             dir  width  meaning
===============  ===  =====  ==============================================
mem_init_done_o  out  1      the sync memory has been zeroed (INIT_STATUS[1])
ecc_used_o       out  1      the armed ECC injection was applied, so the CSR
                             block clears ECC_CTRL[31]
===============  ===  =====  ==============================================

``init_done_o`` stays the lock-table sweep (INIT_STATUS[0]). The slice
merges the error records of the queue-lock home, the AMO unit and the waiter
into its error queue round-robin, and a record that meets a full queue is
dropped and counted, never held.

Range locks, far atomics, wait-on-address and barriers
======================================================

These units are not built in this release. The interface specification
defines their behaviour in full, and the planned structure is given here.

The range home keeps, per domain, 64 entries of 40-bit base and 33-bit size.
One two-stage compare pipeline per slice serves its four domains at one item
per cycle. Stage 1 compares the item with every entry of its domain, and
stage 2 reduces the results and decides, forwarding the held count from one
decision to the next. RANGE_END travels through the pipeline in order with
the items, so its wake pass starts only after every group ahead of it has
been decided. The capacity block of the interface specification is one flag
per domain, cleared at the start of a pass and set by the first compatible
group refused for room. The grant order of "C-Lock: Energy- and
Performance-Efficient Data Synchronization for Multicore Embedded System"
(Section 3.4) is oldest blocked core first. This design keeps that order
among compatible groups but adds the nesting exception, the all-or-nothing
capacity rules and the FULL answer for tiles that already hold entries,
none of which the paper covers, and its Section 3.5 scenario grants core 2
one step earlier than the paper's table.

The AMO unit holds 2,048 words of 64 data and 8 SECDED check bits per slice.
Its pipeline reads the word, corrects it, applies the operation and writes
the whole word back with new check bits, at one operation per cycle. A
younger operation on a word that an older one has not yet written takes the
older result through a bypass, and the issue stage may insert one bubble
between two operations on one word. The bypass carries the uncorrectable
flag. WAIT requests pass through the same pipeline, so a wait and an AMO on
one word are ordered as the pipeline sees them.

The waiter unit keeps 256 entries per slice with word address, byte lanes,
tile and window. Arrival order is kept as a list per address and size, so
the oldest-waiter select is a one-hot match and a choice among at most three
list heads, in two stages.

The barrier unit keeps, per barrier, the member count, a sense bit and a
bitmap of arrived tiles. The last arrival flips the sense, hands the bitmap
to a release engine that sends one release per cycle, and clears the
barrier for the next episode.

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
and frees every register in BACKOFF, all in one cycle. It waits until the
releases have been sent, sends PURGE to slices 0, 1 and so on in turn, and
enables the port again when every PURGE_DONE has arrived and the tile reset
has ended. NEXT
registers, the NI and the router are reset only by rst_ni.

RAMs
====

RAMs sit behind ``cmg_ram_1r1w``, which maps arrays over 4,096 bits to
fakeregfile_128x64 macros (one read and one write port, 128 rows of 64 bits,
bit write mask) and keeps smaller arrays in flops. The wrapper can write one
row of every bank at once for the clearing sweeps.

==================  ============  ===================================  ======
array               size          mapping                              macros
==================  ============  ===================================  ======
lock table          256 x 196     2 row banks x 4 macros wide          8
sync memory data    2,048 x 64    16 row banks                         16
sync memory check   2,048 x 8     256 rows of 8 check bytes, masked    2
==================  ============  ===================================  ======

A lock-table way is 49 bits (valid, 37-bit word, TAIL valid, 6-bit tile,
3-bit index, poisoned), so a set of 4 ways is 196 bits. The sync memory is
not built in this release. Everything else is in flops.

Resets
======

rst_ni is asserted asynchronously and released through ``cmg_rst_sync`` (2
stages). Every flop of control state has it. tile_rst_ni passes through
``cmg_sync`` (2 stages) on both edges and acts as a synchronous clear of the
tile's front end, windows, IRQ registers and gate outputs. An asynchronous
tile reset would corrupt the NEXT registers and network logic that keep
running. Data registers (ARG0, ARG1, RESULT, NEXT register lock words and
wait counters) have no reset because nothing reads them before they are
written.
