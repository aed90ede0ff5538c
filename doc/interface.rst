===============================
Camiguin-SYNC interface
===============================

Camiguin-SYNC is a hardware synchronization subsystem for the tiles of a
many-core mesh. Every tile reaches it through one 4 KiB command page on an
AXI4 subordinate port, and a set of home slices on the same mesh serializes
the work. The subsystem provides FIFO queue locks with shared and exclusive
modes, address-range locks, far atomic operations on a dedicated sync memory,
wait-on-address and barriers. A core that blocks on an operation can have its
clock stopped by the tile's clock controller, and the subsystem wakes it when
the operation completes. Each home slice also has an AMBA CHI completer
port through which agents on the chip's coherent interconnect reach the
slice's sync memory. An APB4 port holds the configuration, the error log and
the counters. The internal structure is described in the Camiguin-SYNC
microarchitecture manual.

Builds and placement
====================

Two builds are provided. They differ only in the configuration struct
``cmg_cfg_t`` (presets ``CmgCfgSmall`` and ``CmgCfgLarge``) and have the same
ports apart from the array sizes.

=====  =====  =====  ======  ===============================================
build  tiles  mesh   slices  slice nodes (x,y) for slice 0, 1, 2 ...
=====  =====  =====  ======  ===============================================
small  16     4x4    2       (1,1) (2,2)
large  64     8x8    8       (1,1) (5,1) (3,2) (7,2) (0,5) (4,5) (2,6) (6,6)
=====  =====  =====  ======  ===============================================

Three presets of ``cmg_cfg_t`` are defined in ``rtl/cmg_pkg.sv``, and only the
first two are shipped. ``CmgCfgReduced`` has the mesh and slices of the small
build with smaller home units, and serves unit layouts, formal proofs and one
top-level testbench. The home-unit sizes and the CHI port's tracker entries
are per slice, except that range entries, the held and open limits and the
group slots are per range domain:

=======  =============  ==============  =========  =========  ===========  =======  ========  ==========  ==========  ===========
preset   range domains  range entries   held       open       group slots  waiters  barriers  lock table  sync words  CHI entries
=======  =============  ==============  =========  =========  ===========  =======  ========  ==========  ==========  ===========
small    4              64              32         32         32           256      64        256 x 4     2,048       32
large    4              64              32         32         32           256      64        256 x 4     2,048       32
reduced  2              16              8          8          8            32       16        16 x 2      256         16
=======  =============  ==============  =========  =========  ===========  =======  ========  ==========  ==========  ===========

The address map keeps its strides at every preset: 4 domains, 64 barrier ids
and 16 KiB of sync space per slice. A preset that implements fewer range
domains, barriers or sync words ignores the index bits above its count, so
domain ids, barrier ids and sync addresses that differ only in those bits
name one domain, barrier or word. At the reduced preset, domains 4s + 2 and
4s + 3 are the same range domain as 4s and 4s + 1, barrier ids 64s + 3 and
64s + 19 are the same barrier, and sync bytes s * 16384 + 8 and
s * 16384 + 2056 are the same word. Two aliased range domains share their
entries, limits, group order and wake passes, so overlapping groups of
different tiles in them exclude each other. The shipped presets implement
the full strides, so nothing aliases there.

Tile t is placed at node x = t mod mesh_x, y = t / mesh_x. Every node holds
one tile, and the nodes listed above also hold a home slice. In the small
build slices 0 and 1 share nodes with tiles 5 and 10. In the large build
slices 0 to 7 share nodes with tiles 9, 13, 19, 23, 40, 44, 50 and 54.

The hop count between two nodes is h = \|x1 - x2\| + \|y1 - y2\|, which is
the number of links an XY route crosses. A tile and the slice at its own node
are 0 hops apart.

Each kind of shared object has a home slice:

============  =====================================  ==========================
object        name                                   home slice
============  =====================================  ==========================
queue lock    40-bit byte address, 8-byte aligned    cmg_lock_slice, see below
sync word     17-bit sync byte address               address bits [16:14]
range domain  global domain d, 5 bits                d >> 2
barrier       global barrier id b, 9 bits            b >> 6
============  =====================================  ==========================

Slice s owns the sync bytes s * 16384 to s * 16384 + 16383, global domains
4s to 4s + 3 and barriers 64s to 64s + 63. A sync address, domain or
barrier whose home slice number is not below the build's slice count does
not exist, and an operation on it ends with MISUSE.

Lock-address hashes
-------------------

A lock address A is 40 bits with A[2:0] = 0. Its home slice and its set in
the home's lock table are given by the package functions
``cmg_lock_slice_hash``, ``cmg_lock_slice`` and ``cmg_lock_set``:

.. code-block:: text

   slice_hash(A) = A[5:3]   ^ A[8:6]   ^ A[11:9]  ^ A[14:12] ^ A[17:15]
                 ^ A[20:18] ^ A[23:21] ^ A[26:24] ^ A[29:27] ^ A[32:30]
                 ^ A[35:33] ^ A[38:36] ^ {2'b00, A[39]}

   slice(A)      = slice_hash(A) & (num_slices - 1)

   set(A)        = A[13:6] ^ A[21:14] ^ A[29:22] ^ A[37:30] ^ {6'b000000, A[39:38]}

The slice hash is a 3-bit fold of the lock word A[39:3], and the set is an
8-bit fold of A[39:6]. The set index does not depend on the slice count, and
note that A[5:3] take part in the slice hash but not in the set. Examples:
A = 0x1040 gives slice hash 0 and set 65, and A = 0x4040 gives slice hash 5
and set 0.

The formula above is for the 256 sets of the shipped presets. A table of S
sets, S a power of two and k = log2(S), folds A[39:6] into k bits, bit i of
A[39:6] going onto set bit i mod k:

.. code-block:: text

   set(A)[j] = XOR of A[6 + i] over i = 0 to 33 with i mod k = j

At S = 256 this is the formula above. The 16 sets of the reduced preset take
A[9:6] ^ A[13:10] ^ ... ^ A[37:34] ^ {2'b00, A[39:38]}, so A = 0x1040 falls
in set 5.

Top-level ports
===============

The top module is ``cmg_top``, with the configuration struct as its parameter
and the AXI and APB request and response structs and the three CHI flit
structs as type parameters. The wrappers ``cmg_small`` and ``cmg_large`` bind
the two presets and the package's structs, and have the same ports.

================  ===  =============  ============================================
port              dir  width          meaning
================  ===  =============  ============================================
clk_i             in   1              the one clock, 425 MHz (2,350 ps)
rst_ni            in   1              subsystem reset, active low
tile_rst_ni       in   tiles          reset of one tile's front end, active low
axi_req_i         in   axi_req_t x T  AXI4 subordinate request per tile
axi_rsp_o         out  axi_rsp_t x T  AXI4 subordinate response per tile
wait_req_o        out  tiles          clock-gate request to the tile's controller
wait_ack_i        in   tiles          clock-gate acknowledge from the controller
wake_o            out  tiles          wake level to the tile's controller
irq_o             out  tiles          interrupt level to the tile's core
apb_req_i         in   apb_req_t      APB4 request, 12-bit address, 32-bit data
apb_rsp_o         out  apb_rsp_t      APB4 response
chi_rst_ni        in   slices         reset of one slice's CHI port, active low
chi_node_id_i     in   11 x S         node ID of one slice's CHI port, a strap
chi_rx*, chi_tx*  i/o  per slice      channels and link handshake of each CHI port
================  ===  =============  ============================================

The CHI signals of every slice are listed under the CHI far-atomic
completer port. In ``cmg_top`` and both wrappers each of them is an unpacked
array indexed by the slice number.

Every input is sampled at the rising edge of clk_i. Outputs change only after
a rising edge, except that the AXI READY and VALID outputs of a tile also
follow that tile's wait_ack_i combinationally, and the control outputs of a
CHI port fall with its chi_rst_ni. They depend on no other input
within the cycle. wait_req_o, wake_o and irq_o depend only on flops.

rst_ni is asserted asynchronously and released synchronously inside (two
stages). rst_ni and each chi_rst_ni must stay low across at least three
rising edges of clk_i, because the state on each side of the CHI port's
boundary sees the other side's reset through two-stage synchronizers.
tile_rst_ni is synchronized on both edges (two stages), so its
effect starts and ends two cycles after the input changes. A low level of
tile_rst_ni that is present at no rising edge can be missed.

The AXI port of each tile is AXI4 with 32-bit address, 64-bit data, 8-bit
ID, carried in the package structs ``cmg_axi_req_t`` and ``cmg_axi_rsp_t``. Only
address bits [11:0] are decoded, so the system interconnect places each
tile's page. AxCACHE, AxPROT, AxQOS and AxREGION are ignored.

Command page
============

The page holds 16 operation windows at offsets w * 0x80 (w = 0 to 15),
followed by page registers at 0x800. Every register is 64 bits wide. A core
starts an operation by writing a launch register of a window, then reads the
window's STATUS or blocks on its WAIT register. Each window runs one
operation at a time, so a core can keep up to 16 operations in flight.

Window registers
----------------

=======  ===========  ===========  ==========================================
offset   name         access       contents
=======  ===========  ===========  ==========================================
0x00     ARG0         RW           AMO operand, WAIT expected value, range size
0x08     ARG1         RW           compare value of a compare-and-swap
0x10     LOCK_ACQ     W, launch    acquire a queue lock
0x18     LOCK_REL     W, launch    release the lock held by this window
0x20     AMO          W, launch    far atomic operation
0x28     WAIT_ADDR    W, launch    wait while a sync word equals ARG0
0x30     RANGE_ADD    W, launch    add one range item to the window's group
0x38     RANGE_BEGIN  W, launch    acquire the collected range group
0x40     RANGE_END    W, launch    release the range group held by this window
0x48     BARRIER      W, launch    arrive at a barrier
0x50     STATUS       R            state of the window's operation
0x58     RESULT       R            old value returned by the last AMO
0x60     WAIT         R, blocking  STATUS, held while the window is PENDING
0x68     (reserved)   none         0x68, 0x70 and 0x78 answer SLVERR
=======  ===========  ===========  ==========================================

ARG0 and ARG1 can be written in any window state. A launch copies them, so a
later write does not change an operation in flight, and it leaves them
unchanged. Both read zero after rst_ni and after a tile reset, so a launch
that uses an operand not written since the reset sees zero (a RANGE_ADD then
has size 0 and ends MISUSE). The data fields of the launch registers are:

==========  =========  =====================================================
register    bits       field
==========  =========  =====================================================
LOCK_ACQ    [39:0]     lock address, 8-byte aligned
LOCK_ACQ    [48]       mode, 0 = exclusive (writer), 1 = shared (reader)
LOCK_REL    [0]        clear poison, ignored on a window holding shared
AMO         [16:0]     sync byte address, aligned to the operand size
AMO         [35:32]    opcode (table below)
AMO         [40]       size, 0 = 32 bits, 1 = 64 bits
AMO         [45:44]    wake mode, 0 = none, 1 = one, 2 = all
WAIT_ADDR   [16:0]     sync byte address, aligned to the operand size
WAIT_ADDR   [40]       size, 0 = 32 bits, 1 = 64 bits
RANGE_ADD   [39:0]     range base (byte address)
RANGE_ADD   [52:48]    global domain
BARRIER     [8:0]      global barrier id
BARRIER     [22:16]    member count, 1 to the number of tiles
==========  =========  =====================================================

Bits not listed are ignored, and RANGE_BEGIN and RANGE_END ignore their data.

STATUS (and the value returned by WAIT) has these fields. Bits [63:7] read
zero.

======  ======  ==============================================================
bits    name    meaning
======  ======  ==============================================================
[3:0]   code    status code (table below)
[4]     poison  the lock held by this window was granted poisoned
[5]     hold    the window holds a queue lock or a range group
[6]     shared  the queue lock held by this window was acquired shared
======  ======  ==============================================================

After an AMO completes with OK, RESULT holds the old value of the sync word,
zero-extended for a 32-bit operation. After any other answered operation its
value is not specified, and it has no reset.

Page registers
--------------

=======  ==========  ======  ==================================================
offset   name        access  contents
=======  ==========  ======  ==================================================
0x800    IRQ_STATUS  R, W1C  [0] lease, [1] error log, [2] doorbell
0x808    IRQ_ENABLE  RW      [2:0] enable per IRQ_STATUS bit
0x810    TILE_INFO   R       [5:0] tile id, [15:8] tile count,
                             [19:16] windows - 1 (15), [23:20] NEXT registers - 1 (7)
0x818    (reserved)  none    0x818 to 0xFFF answer SLVERR
=======  ==========  ======  ==================================================

IRQ_STATUS and IRQ_ENABLE read zero after either reset. Every IRQ_STATUS bit
is set by its event and cleared by writing 1. The doorbell bit is set by an
APB write to DOORBELL naming this tile. The error bit is set in every cycle
in which the error log holds at least one record and this tile is the one
named in ERR_TARGET, so a clear takes effect only once the log is empty. The
lease bit is set when a lease held by this tile expires, as described under
LEASE_LIMIT. When an event and a clearing write meet in one cycle, the
event wins. irq_o is the OR of IRQ_STATUS & IRQ_ENABLE.

Status codes
------------

====  ===========  ===============================================================
code  name         meaning
====  ===========  ===============================================================
0     IDLE         no operation since reset, or range items being collected
1     PENDING      the operation is in progress
2     OK           completed, or the window holds what it acquired
3     MISMATCH     WAIT found a value different from the expected one
4     FULL         a home table had no room (range group or waiter entry)
5     ECC          an uncorrectable error in the sync word, nothing written
6     NO_NEXT      LOCK_ACQ found no free NEXT register in the tile
7     DUP_LOCK     LOCK_ACQ of a lock that the tile already holds or waits for, in any mode
8     NOT_HELD     LOCK_REL or RANGE_END on a window that holds nothing
9     MISUSE       a malformed or inconsistent command
10    UNSUPPORTED  reserved for a build without the home unit, never returned here
====  ===========  ===============================================================

Codes 11 to 15 are never returned. A NACK from a full lock-table set is not
a status code, because the tile retries it without software.

Window states
-------------

A window is in one of five states, shown by STATUS:

==========  ===============  ====  ===============================================
state       code             hold  entered by
==========  ===============  ====  ===============================================
IDLE        IDLE             0     either reset
COLLECTING  IDLE             0     a RANGE_ADD accepted in IDLE or DONE
PENDING     PENDING          0     a launch that sends a request and waits for it
HOLDING     OK               1     a lock grant or a range grant
DONE        the final code   0     any other completion, refusal or release
==========  ===============  ====  ===============================================

The poison bit reads 1 only in HOLDING after a poisoned lock grant, and the
shared bit only in HOLDING after a shared grant. A launch beat with at least
one strobe set is checked against the window state before anything else:

==========================  ================================================
window state                launch writes accepted (all others answer SLVERR)
==========================  ================================================
IDLE, DONE                  every launch register
COLLECTING                  RANGE_ADD and RANGE_BEGIN
PENDING                     none
HOLDING a queue lock        LOCK_REL
HOLDING a range group       RANGE_END
==========================  ================================================

A launch answered SLVERR has no effect. An accepted launch answers OKAY even
when the operation then ends with an error code, which software reads from
STATUS.

Operations
==========

Every operation below is started by one launch write. The table gives what
the launch does and how the window ends. Refusals are decided in the tile
and send nothing to a home.

============  ==========================  =======================  ==================================
launch        request sent                window ends when         codes
============  ==========================  =======================  ==================================
LOCK_ACQ      ACQ to the lock's home      the grant arrives        OK, DUP_LOCK, NO_NEXT, MISUSE
LOCK_REL      GRANT to successor or REL   at once                  OK, NOT_HELD
AMO           AMO to the word's home      the answer arrives       OK, ECC, MISUSE
WAIT_ADDR     WAIT to the word's home     woken or answered        OK, MISMATCH, FULL, ECC, MISUSE
RANGE_ADD     RANGE_ITEM to the domain    at once (COLLECTING)     MISUSE
RANGE_BEGIN   RANGE_BEGIN with the count  granted or refused       OK, FULL, MISUSE
RANGE_END     RANGE_END                   at once                  OK, NOT_HELD
BARRIER       BARRIER arrival             the barrier releases     OK, MISUSE
============  ==========================  =======================  ==================================

Queue locks
-----------

A queue lock is named by a 40-bit byte address, 8-byte aligned. The lock
does not correspond to memory. A tile holds the locks it acquires in 8 NEXT
registers, one per lock held or waited for, and a window that acquired a lock
stays HOLDING until it releases it.

LOCK_ACQ is checked in this order, and the first match ends the window
without a request:

1. MISUSE if A[2:0] is not zero.
2. DUP_LOCK if a NEXT register of the tile is waiting for, holding or passing
   on the same lock in either mode (any state except FREE, RELEASING and
   ACTIVATING).
3. NO_NEXT if no NEXT register is FREE.

Otherwise the window goes PENDING, a FREE NEXT register is taken and ACQ goes
to the home. The home either grants at once (the lock was free), or queues the
request behind the current tail, or answers NACK when the lock's set has no
free way. A NACK is retried by the tile after at least NACK_BACKOFF cycles, as
often as needed, with the window PENDING throughout. When the grant arrives
the window becomes HOLDING with code OK, hold 1, the grant's poison bit and
the shared bit of the acquire.

A tile can acquire the same lock again while its own last release of it is
still completing (the NEXT register is RELEASING, or ACTIVATING after a
handoff to readers), because such a register does not count for DUP_LOCK.

LOCK_REL on a window HOLDING a lock ends the window at once with OK, hold 0,
poison 0 and shared 0. What the NEXT register sends depends on its mode:

* A writer with a known writer successor grants it directly, and the home
  sees nothing.
* A writer with a known reader successor grants it directly and then sends
  ACTIVE to the home. The register stays busy (ACTIVATING) until the home
  has taken the group's size.
* A writer with no known successor sends REL to the home and stays busy
  (RELEASING) until the home frees the lock or a successor appears.
* A reader always sends REL to the home. With a known successor the
  register is freed at once, and otherwise it stays RELEASING until the home
  answers or a successor appears.

LOCK_REL on an IDLE or DONE window ends it with NOT_HELD and sends nothing.

Poison marks a lock whose holder was reset under the poison recovery policy.
Every grant of a poisoned lock shows poison 1 in STATUS until a writer
releases it with LOCK_REL data[0] = 1 (clear poison). A release without the
clear passes the poison on to the next holder. A poisoned lock released with
no waiter keeps its lock-table entry, so the next acquire is granted poisoned.
If that set is full when another lock needs a way, one such poisoned free
entry is evicted (which one is free), the mark is lost and an error record
ErrPoisonEvicted is logged with the evicted lock address.

A lock holds its way until every window that was granted it has released
it, by LOCK_REL or by a tile reset, and the REL of every such release has
reached the home. When the last holders were a reader group granted by a
writer, the group's ACTIVE must have reached the home as well. Reader RELs
can reach the home in any order, so the REL of the last LOCK_REL is not
enough. Each REL arrives no earlier than 2hk + 4 cycles after its own
LOCK_REL W beat, hk from that releasing tile to the home. Only then can a
kept entry be evicted. At zero load, an ACQ that needs a way in the full set
can evict the entry once it reaches the home after every one of these RELs
and, after such a group, once its LOCK_ACQ W beat is also accepted at least
2hL cycles after the group's first grant (both as described under queue
order below). An earlier ACQ cannot evict it, and is NACKed when the set is
full.

A set has 4 ways. A NACK happens only when every way holds a lock that a tile
holds or waits for, or one of whose RELs or whose last reader group's ACTIVE
has not yet reached the home. The lock table is cleared after rst_ni, and until
that sweep ends (128 cycles) queue-lock requests wait at the home. They are
neither NACKed nor dropped.

Shared and exclusive modes
~~~~~~~~~~~~~~~~~~~~~~~~~~

LOCK_ACQ with data[48] = 1 acquires the lock shared, as a reader, and with
data[48] = 0 exclusive, as a writer. A writer holds the lock alone. Readers
that follow one another in the queue form a group and hold the lock
together. In both modes the queue order is the order in which the home
accepts the ACQs, which a test fixes at the ports as described under queue
order below. A writer is granted after every waiter ahead of it has
released, and a reader after every writer ahead of it has released. Neither
mode can therefore starve the other. For exclusive-only use, the limits and
outcomes of release 1.0 all hold unchanged.

A reader whose ACQ reaches the home while a reader group holds the lock and
no writer is queued joins that group without waiting for any release. The
home grants it at once, unless the group's ACTIVE (below) has not reached
the home yet, in which case the grant can come from the reader queued just
before it. Any other reader waits behind the last queued writer, in the
group that the writer's release will grant.

=====================  ===================  ====================================================
lock passes from       to                   by
=====================  ===================  ====================================================
writer                 writer               GRANT from the writer's tile, as in release 1.0
writer                 first reader of the  GRANT from the writer's tile, followed by ACTIVE to
                       next group           the home off the handoff path
reader                 next reader of its   GRANT from the reader's tile as soon as the reader is
                       group                granted, ahead of its own release
a group's last reader  writer               GRANT from the home once it has counted every
                                            release of the group
=====================  ===================  ====================================================

A reader never grants a writer. Every reader release goes to the home,
which alone counts the readers of the group that holds the lock, so the
handoff from a reader group to the writer behind it is the one handoff that
passes through the home. When a writer grants a group, the home learns of
it only from that writer's ACTIVE. When a writer queues behind a
group whose ACTIVE the home has not yet taken, the home sends the group's
size to the writer ahead of the group (COUNT), which passes it back in its
ACTIVE.

A reader's grant carries the poison mark as the writer ahead of its group
passed it on, or as the lock's entry kept it when no writer preceded the
group, whether the grant comes from that writer, from another reader or
from the home. Readers never poison or clear a lock. LOCK_REL data[0] is
ignored on a window holding shared, and a tile reset releases a reader
without poison under either recovery policy. The writer behind a group is
granted with the mark the group was granted with, and can clear it.

An ACQ is NACKed in either mode only when its lock has no entry at the home
and every way of its set is in use, and it is retried after NACK_BACKOFF as
described above. An ACQ of a lock that has an entry is never NACKed. A tile
cannot upgrade a shared hold, because a second LOCK_ACQ of the same lock ends
with DUP_LOCK in any mode. A reader that wants the lock exclusive releases it
first, and its new ACQ queues behind every ACQ accepted before it.

Queue order
~~~~~~~~~~~

The home takes the requests of a lock one at a time, and the order in which
it accepts the ACQs is the queue order in both modes. This order is not seen
at the ports. ACQs from different tiles can reach the home in either order,
and a test relies only on the order that the rules below fix. A NACKed ACQ
takes its place only when a retry is accepted, so the rules apply to ACQs
that are not NACKed. An ACQ that reaches the home while a window holds the
lock is never NACKed.

At any load, an ACQ is ahead of another ACQ of the same lock when its window
was granted before the other's LOCK_ACQ W beat was accepted.

At zero load the messages below arrive at fixed times, with hop counts
taken to the lock's home. A group's first grant is the edge at which the
first reader of a reader group is seen granted (its wake_o rises, or a WAIT
or STATUS read returns HOLDING), and hL is the hop count of the writer that
granted the group.

==================================================  ============================================
message                                             arrives
==================================================  ============================================
ACQ or REL, at the home                             2h + 4 cycles after the W beat of its launch
FWD naming an ACQ, at the tile queued just ahead    2(hW + hP) + 10 cycles after that LOCK_ACQ
of it                                               W beat, hW from the acquiring tile and hP
                                                    from the tile ahead
ACTIVE of a writer that knows its reader successor  2hL + 5 cycles after that LOCK_REL W beat
when its LOCK_REL W beat is accepted, at the home
first ACTIVE of any reader group granted by a       no later than 2hL cycles after the group's
writer, at the home                                 first grant
==================================================  ============================================

Load can only lengthen the first three times, so they are lower bounds at
any load. The last holds at zero load only.

Two requests of one lock from different tiles, hA and hB hops from the home,
therefore reach it in the order of their W beats when the second W beat
(hB) is accepted more than 2(hA - hB) cycles after the first (hA). With
equal hop counts one cycle is enough. Requests closer together than that can
reach the home in either order. A request whose W beat is accepted at least
2hL cycles after a group's first grant reaches the home after that group's
first ACTIVE. When a writer's ACQ reaches the home behind the group before
that ACTIVE, a second ACTIVE with the group's size can follow, as in the
last row of the bounds under Targets.

Zero load means that these messages meet no other message on their way.
Note that messages of the same lock can delay a request at a router they
share: a GRANT passed between tiles, a tile's report of its wait (see
WAIT_SUM) and an answer to the tile at the home's node. A test that relies on
a margin of one cycle keeps them away from the requests it orders.

Far atomics
-----------

The sync memory is 16 KiB per slice of 64-bit words with SECDED, addressed by
a 17-bit byte address. A 32-bit operation uses address bit 2 to select its
half of the word (0 = bits [31:0], 1 = bits [63:32]) and ARG0[31:0] and
ARG1[31:0] as operands. A 64-bit operation uses all of ARG0 and ARG1. The
old value goes to RESULT, zero-extended for 32 bits. Min and max compare at
the operation's width.

======  ====  ========================  =========================================
opcode  name  new value                 note
======  ====  ========================  =========================================
0       LOAD  old                       writes nothing, wakes nobody
1       SWAP  ARG0
2       ADD   old + ARG0                wraps at the operation width
3       AND   old & ARG0
4       OR    old | ARG0
5       XOR   old ^ ARG0
6       SMIN  min(old, ARG0) signed
7       SMAX  max(old, ARG0) signed
8       UMIN  min(old, ARG0) unsigned
9       UMAX  max(old, ARG0) unsigned
10      CAS   ARG0 if old == ARG1       otherwise the word is unchanged
======  ====  ========================  =========================================

The AMO launch ends with MISUSE and sends nothing when the address is not
aligned to the size (bits [1:0] for 32 bits, [2:0] for 64 bits), the address
lies at or beyond num_slices * 16384, the opcode is above 10, or the wake
mode is 3.

An AMO changes the value when its new value differs from the old one in the
bytes it covers. Only a value-changing AMO wakes waiters. With wake mode ONE
it wakes the oldest waiter on that word whose bytes overlap the bytes
written, and with ALL it wakes every such waiter. A 64-bit AMO covers both
halves. Mode NONE wakes nobody.

A single-bit error in the word is corrected, the corrected word is written
back (also by LOAD), an ErrEccCorrected record is logged, and the operation
completes normally. A double-bit error leaves the word unchanged, ends the
operation with ECC (RESULT unchanged), and logs ErrEccFatal with the sync
address. An operation that follows on the same word before the failed one
would have written it also ends with ECC and writes nothing. Every operation
that ends with ECC logs one ErrEccFatal (ChiEccFatal for a CHI request).
Because nothing rewrites the word, it keeps answering ECC until the next
rst_ni. The ECC injection registers flip chosen stored bits of the next write
to one word, so tests can create both cases.

The sync memory reads zero after rst_ni. Requests wait at the home until the
clearing ends (INIT_STATUS bit 1).

Wait on address
---------------

WAIT_ADDR names a sync word and a size, and ARG0 holds the expected value
(ARG0[31:0] for 32 bits). The home compares the word with the expected value
when the request reaches its pipeline. If they differ, the window ends with
MISMATCH. If they are equal, a waiter entry is recorded and the window stays
PENDING until a value-changing AMO wakes it, which ends it with OK. A home has
256 waiter entries, and a WAIT that finds none free ends with FULL. A
double-bit error in the word ends it with ECC. The alignment and range checks
are those of AMO.

A wake-one is never lost to a tile reset. When it reaches a window that the
reset dropped, it goes back to the home, which wakes the next waiter on
those bytes as if the AMO had woken it. If no waiter is left, an
ErrWakeDropped record is logged with the sync address. A tile reset removes
every waiter entry of the tile.

Range locks
-----------

A range lock covers a group of up to 8 byte ranges in one global domain. A
core adds the items to a window with RANGE_ADD (base in the launch data, size
in bytes in ARG0), then writes RANGE_BEGIN. The group is granted whole or
not at all. While it waits, the window is PENDING, and when it is granted the
window becomes HOLDING with code OK and hold 1. RANGE_END releases the group
and ends the window at once with OK.

A RANGE_ADD ends with MISUSE when the size is 0 or above 2^32, when base +
size - 1 exceeds 2^40 - 1, when the domain is at or beyond 4 * num_slices,
when its domain differs from the group's first item, or when it would be the
ninth item. A MISUSE on the first item sends nothing and ends the window.
A MISUSE on a later item makes the tile send RANGE_BEGIN with count 0 so the
home frees the items already sent. The home answers a count of 0 with FULL,
even when it holds no item of the window. The window stays PENDING until that
answer arrives and then ends with MISUSE. A
RANGE_BEGIN on a window with no items ends with MISUSE and sends nothing.

Each item is sent to the domain's home as soon as it is added. The home
keeps 64 entries per domain, at most 32 held and at most 32 waiting or being
collected. An item that finds no free waiting entry is discarded. RANGE_BEGIN
carries the item count, and when it differs from the number of items the
home collected for that tile and window, the home frees them and the window
ends with FULL.

An item X of tile T conflicts with an entry E when all of these hold:

* E belongs to another tile,
* the byte ranges of X and E overlap,
* E is held, or belongs to a waiting group older than X's group,
* X does not lie wholly inside one range that T holds in the domain.

The last rule lets a tile nest a group inside a range it already holds, even
while other tiles wait on those bytes. Entries of the same tile never
conflict. A group is compatible when none of its items conflicts.

A group fits when the held entries of the domain have room for all of its
items (held count plus group size at most 32) and the domain is not
capacity-blocked. A domain becomes capacity-blocked when a compatible group
is refused because it does not fit, whether that group then waits or is
answered FULL, and the block is re-evaluated by every
wake pass as described below. Decisions are:

=====================  ====  =========================================================
group                  fits  outcome
=====================  ====  =========================================================
compatible             yes   granted, its items become held
compatible             no    FULL if the tile already holds entries in the domain,
                             otherwise waits (and the domain becomes capacity-blocked)
not compatible         any   waits
=====================  ====  =========================================================

A compatible group that does not fit and whose tile holds nothing in the
domain waits for room. A tile that already holds entries there gets FULL
instead, because its core may be the one whose release would make room, and
waiting would deadlock it. This applies both when the group arrives and in
every wake pass.

The age of a group is the order in which its RANGE_BEGIN is decided at the
home. RANGE_END releases the window's group and starts a wake pass once every
group begun ahead of that END has been decided. A pass visits the waiting
groups oldest first. It starts with the capacity block cleared, and it grants
each group that is compatible and fits, counting the entries granted earlier
in the same pass. The first compatible group that does not fit sets the
block, and from then on every younger group in the pass is refused, waiting
or answered FULL by the table above. The block stays as the pass left it, so
while an older compatible group waits for room, every newly begun group waits
behind it (or gets FULL if its tile holds entries in the domain). An END that
arrives during a pass schedules one more pass.

A PURGE removes every item and group of its tile in the four domains of the
slice. Each domain in which it removed a held or a waiting entry gets a wake
pass, started once every group begun ahead of the PURGE has been decided. A
group that waited only behind a removed group is therefore granted without a
further END. A lease expiry releases nothing, so RANGE_END and PURGE are the
only events that can make a waiting group grantable.

The grant that such an event allows is bounded as in the table below, at zero
load on the other domains of the slice and with the network taking the
answer. k is the item count of the granted group and n the number of items
of the older waiting groups that the pass visits first, one per cycle, so n +
k is at most 32. At the home slice the count runs from the cycle in which the
network presents the END or PURGE to the slice to the cycle in which the
slice presents the RANGE_RSP with OK to the network. The range home takes the
request one cycle after the slice, so 11 + n + k and 8 + n + k of the counts
are spent in the range home itself. At the ports, h1 is the hop count from
the releasing or reset tile to the home and h2 from the home to the waiting
tile, and the count ends when wake_o of the waiting tile rises for a WAIT
read held on the window.

=========  ==================  ==========================================
event      at the home slice   at the ports
=========  ==================  ==========================================
RANGE_END  12 + n + k          2(h1 + h2) + 20 + n + k, from the edge at
                               which the RANGE_END W beat is accepted
PURGE      9 + n + k           2(h1 + h2) + 15 + n + k, from the cycle in
                               which the reset tile injects the PURGE
=========  ==================  ==========================================

The figures at the ports add the tile agent's 2 cycles from a W beat to the
injection and 2 cycles from the ejection of an answer to wake_o, and the
network's 2(h + 1) cycles each way, to the count at the home slice. The
recovery steps that run before a reset tile injects its PURGE are not
counted. When a PURGE starts passes in several domains, they run lowest
domain first, and a pass ahead of the waiter's own adds 4 cycles, or 5 plus
the items it visits when it visits any. The count at the range home is
measured by range_wake_latency, range_purge_wake and range_purge_wake_2
(``make test``), which fail past it. The other terms come from the budgets
of the other units. The top-level tests check the figure at the ports only
loosely, as the README notes under known issues.

The four-core scenario of "C-Lock: Energy- and Performance-Efficient Data
Synchronization for Multicore Embedded System" (Section 3.5 and its scenario
table) runs as follows on tiles 0 to 3, one step per row. Tile 1 uses one
window for its first group and another for its second.

====  =====================================  ========================================
step  operation                              outcome
====  =====================================  ========================================
T0    tile 1: 0x100/4, 0x104/4, begin        tile 1 granted
T1    tile 3: 0x100/4, begin                 tile 3 waits (gated)
T2    tile 1: 0x108/4, begin                 tile 1 granted
T3    tile 0: 0x10A/1, begin                 tile 0 waits (gated)
T4    tile 2: 0x108/4, begin                 tile 2 waits (gated)
T5    tile 1: end of the 0x108 group         tile 0 granted, tiles 2 and 3 wait
T6    tile 0: end                            tile 2 granted, tile 3 waits
T7    tile 1: end of the 0x100 group         tile 3 granted
T8    tile 2: end                            nothing waits on 0x108
T9    tile 3: end                            all ranges free
====  =====================================  ========================================

The gate order is 3, 0, 2 and the grant order of the gated tiles is 0, 2, 3.
The paper's table ungates core 2 at T7. Here tile 2 is granted at T6, one
step earlier, because nothing overlapping 0x108 to 0x10B is held once tile 0
ends.

Barriers
--------

BARRIER names a global barrier and a member count m. The first arrival of an
episode fixes m, and the window of every arrival stays PENDING until m
distinct tiles have arrived. The last arrival releases every arrived window
with OK and starts a new episode. An arrival with m = 1 completes at once.
The launch ends with MISUSE and sends nothing when m is 0 or above the tile
count or the barrier lies beyond the build. At the home, an arrival whose m
differs from the episode's, or a second arrival of one tile in one episode,
ends with MISUSE and does not count toward the episode.

A tile reset removes the tile's arrival from the episode in progress. The
other members keep waiting, and the episode still needs m distinct tiles,
so the reset tile (or another) must arrive again. While any arrival remains
the episode keeps its m. When the removed arrival was the only one, the
barrier is empty and the next arrival fixes m again. A release that the
reset tile's window would have received is dropped with the window. Barrier
waits are not counted in WAIT_SUM.

Blocking on WAIT
----------------

A read of WAIT on a window that is not PENDING returns STATUS at once. On a
PENDING window the read is held until the operation completes, and then
returns the final STATUS. If an enabled interrupt is pending (IRQ_STATUS &
IRQ_ENABLE not zero) when the read is accepted, or becomes pending while it
is held, the read instead returns STATUS with code PENDING, and the operation
stays in place. Software reads WAIT again after its handler. When completion
and interrupt appear in the same cycle, the read returns the final STATUS.
The held read is what lets the tile's clock controller stop the core clock,
as described under the clock-gate handshake.

A held read is the oldest read of the port, so later reads of that tile
wait behind it. Writes are not held by it.

Tile information
----------------

TILE_INFO gives the tile's own id, the build's tile count (16 or 64), and
the fixed counts of 16 windows and 8 NEXT registers, each minus one.

Where requests meet
===================

Operations of one tile on one home are executed in launch order, except that
a launch on another window can overtake an ACQ that is waiting out a NACK.
Everything else that can meet on one object has the outcome below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - requests
     - outcome
   * - ACQs of one lock from several tiles
     - Order free, except as fixed under queue order. Grants follow the order in which the home accepts the ACQs. A writer is granted only after every earlier waiter has held and released, and a reader only after every earlier writer has.
   * - ACQ after a NACK
     - The NACKed request has no place in the queue until a retry is accepted, so later ACQs can pass it.
   * - A writer's REL and an ACQ of the same lock
     - Order free. Either the home frees the lock and grants the ACQ, or it forwards the ACQ to the releaser, which grants it and, when the acquirer is a reader, then sends ACTIVE. The acquirer is granted exactly once, with the same poison bit either way.
   * - A reader's REL and an ACQ of the same lock
     - Order free. A reader's ACQ is granted by the home or by the releasing reader's tile, and a writer's ACQ only after that release. The acquirer is granted exactly once, with the same poison bit either way.
   * - A reader's ACQ and a writer's ACQ while a reader group holds the lock
     - Order free. If the home takes the reader's ACQ first and no writer is queued behind the holding group, the reader joins that group without waiting for a release, and the writer also waits for it. Otherwise the reader waits behind every writer that the home took before it.
   * - A writer's ACQ and the ACTIVE of the reader group ahead of it
     - Order free. If the home takes the ACTIVE first, the writer queues behind the group as it stands. Otherwise the group's size reaches the home through the writer ahead of the group (COUNT, then ACTIVE). The writer is granted once, by the home, after every reader of the group has released.
   * - A reader's REL and the ACTIVE of its group
     - Order free. A release that reaches the home first is counted against the group, and no writer is granted before the home has taken the ACTIVE and every reader of the group has released.
   * - A reader that releases and acquires again, repeatedly, before the ACTIVE of its group reaches the home
     - Order free. With no writer queued behind the group, every new ACQ joins the same group, however often this repeats. Otherwise it waits behind the last queued writer. Each release counts against the group that the reader left, the ACTIVE is still taken, and the NEXT register of the writer that granted the group is freed.
   * - ACQ of a lock that the tile is still releasing
     - Accepted. The tile joins the queue after its own release, behind any waiter already forwarded to it.
   * - AMOs on one word
     - Order free. Results equal one serial order, each seeing the value the previous one wrote.
   * - WAIT and AMO on one word
     - Order free. If the AMO is first, the WAIT compares with its new value. If the WAIT is first, it is recorded and the AMO wakes it by its wake mode.
   * - Wake-one with several waiters
     - The oldest waiter whose bytes overlap the written bytes is woken.
   * - WAITs of several tiles on a home with few free waiter entries
     - Order free. Entries go to the WAITs in the order the home executes them, and a WAIT that finds none ends with FULL.
   * - A returned wake-one and WAITs on the same bytes
     - The returned wake goes to the oldest waiter on those bytes when the WAKE_RETURN reaches the home, which can be a WAIT recorded after the waking AMO.
   * - RANGE_ADDs of several tiles to a domain with few free entries
     - Order free. Items take entries in the order the home receives them, and a group that lost an item ends FULL at its RANGE_BEGIN.
   * - RANGE_BEGINs that overlap
     - Order free. The first decided is granted, the other waits, and at most one holds overlapping bytes.
   * - RANGE_BEGIN and a RANGE_END on overlapping bytes
     - Order free. The group is granted either at once or by the END's wake pass, and is never left waiting.
   * - Waiting range groups
     - Granted oldest first among compatible groups, subject to the capacity rules above.
   * - Arrivals at one barrier
     - Order free. The last arrival releases all.
   * - Arrivals at one barrier with different member counts
     - Order free. The first arrival of the episode fixes m, and an arrival whose m differs from it ends with MISUSE.
   * - Tile reset of a member and the last arrival of an episode
     - Order free. If the PURGE is first, the episode needs one more arrival. Otherwise the episode is released and the reset tile's release is dropped.
   * - A STATUS or WAIT read and a launch on one window, the read issued before the launch's B
     - Order free. The read shows the window before or after the launch.
   * - ECC_CTRL arm and an operation in flight on ECC_ADDR
     - Order free. The injection goes to the first write of the word that the home executes after the arm reaches it.
   * - ERRLOG_POP and a record arriving at a full log
     - If both occur in one cycle, the pop takes effect first and the record is kept.
   * - A release and the end of its lease
     - Order free. A LOCK_REL or RANGE_END accepted between L and L + L/16 + 24 cycles after the window first read HOLDING can come before or after the expiry, so the LeaseExpired record is logged at most once and possibly not at all.
   * - Completion and interrupt on a held WAIT read
     - The completion wins if both occur in one cycle.
   * - Doorbell and IRQ_STATUS clear
     - The doorbell wins if both occur in one cycle.
   * - Completion and gate entry
     - See the clock-gate handshake. The wake is never lost.
   * - Tile reset and an answer in flight
     - The answer is dropped. A lock grant is still taken by the NEXT register and passed on.
   * - Tile reset and a NEXT register of the tile
     - The outcome depends on the register's state, as in the table below.

CHI operations meet tile operations as described under the CHI far-atomic
completer port.

A tile reset leaves every NEXT register of the tile to finish its part of the
queue without its window. The poison policy is RECOVERY bit 0.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - register state
     - writer
     - reader
   * - WAITING
     - Abandoned. When the grant arrives, the lock is passed on at once as a release would, with poison under the poison policy.
     - Abandoned. When the grant arrives, it is passed to a reader successor as for any reader, and the register then releases with the poison mark of its grant only.
   * - BACKOFF (NACKed)
     - Freed at once, because no grant will come.
     - Freed at once, because no grant will come.
   * - HELD
     - Released as LOCK_REL without clear poison, with poison under the poison policy. With a reader successor it also sends the group's ACTIVE to the home.
     - Released as LOCK_REL, with the poison mark of its grant only.
   * - RELEASING
     - Unchanged. It ends on REL_DONE, or on a FWD whose successor it grants with the poison it released with, sending ACTIVE as well when the successor is a reader.
     - Unchanged. It ends on REL_DONE, or on a FWD. It grants the successor named in that FWD only when the successor is a reader that the home did not grant itself.
   * - ACTIVATING (granted a reader group, sent ACTIVE without a size)
     - Unchanged. It ends on ACTIVE_ACK, or on COUNT, after which it sends ACTIVE with the size.
     - Not reached by a reader.

AXI behaviour
=============

The port accepts every burst type (INCR, WRAP with 2, 4, 8 or 16 beats,
FIXED) up to 256 beats. Each beat is one register access at its beat address
as AXI defines it, done in beat order, and a FIXED burst repeats one register.
A burst that crosses the 4 KiB page breaks the AXI rules and its outcome is
not specified.

Narrow transfers (AxSIZE below 3) and partial strobes are legal. The register
is selected by address bits [11:3]. A read returns the whole 64-bit register
on the data bus, and the core takes its lanes. A write uses the WSTRB bits
that lie inside the beat's byte lanes, given by the beat address and AxSIZE,
and ignores the others. On ARG0, ARG1, IRQ_STATUS and IRQ_ENABLE only the
strobed bytes are written. On a launch register the unstrobed bytes read as
zero, and every beat with any strobe set launches, while a beat with no strobe
is ignored and answers OKAY. Note that a launch register written as two 32-bit
beats launches twice, each time with the other half zero, so a launch with
fields above bit 31 (a lock address above 4 GiB, an AMO, a 64-bit WAIT_ADDR, a
RANGE_ADD) must be written as one 64-bit beat.

Reads of launch registers and of reserved offsets, and writes to STATUS,
RESULT, WAIT, TILE_INFO and reserved offsets, answer SLVERR, return zero data
and change nothing. A write burst has one B response, SLVERR if any beat was
SLVERR and OKAY otherwise. A read burst gives each beat its own RRESP.

Exclusive accesses (AxLOCK = 1) are treated as normal accesses and answered
OKAY, never EXOKAY.

Several transactions with any IDs can be outstanding. Reads are answered in
the order they were accepted, and so are writes. There is no order between a
read and a write unless the core waits for the write's B before issuing the
read, so software reads STATUS or WAIT of a launch after its B response. The
port accepts at most one W beat and one read beat per cycle, and may hold
WREADY low until the write's AW has been accepted. B and R carry the ID of
their request.

While rst_ni is low, and until its synchronized copy has ended, every READY
and VALID output of every AXI port is low. While a tile is in reset or running
its recovery sequence, its AXI port has every READY low, and open transfers
of that port are dropped without B or R. While wait_ack_i is high the port
is frozen as described below.

Clock-gate handshake
====================

Each tile has a clock controller, which is a testbench model. A core that
blocks reads the WAIT register of a PENDING window, and the tile then asks
its controller to stop the core clock. The handshake uses wait_req_o,
wait_ack_i, wake_o and the tile's AXI port, under these rules:

1. wait_req rises only when a WAIT read is held on a PENDING window, no other
   AXI transfer of the tile is open, no enabled interrupt is pending, wake is
   low and wait_ack is low. No other transfer is open when no AWVALID, WVALID
   or ARVALID is high at the port, no write awaits its B and no read beat
   other than the held one is outstanding. A WAIT read counts as held from
   the second cycle after its AR handshake. wait_req rises in the cycle after
   these conditions hold.
2. The controller raises wait_ack while it sees wait_req high. It stops the
   core clock at least one cycle after raising wait_ack, and only if
   wait_req is still high and wake is low at that time.
3. wait_req falls when the held read is answered (the operation completed or
   an enabled interrupt is pending), when the tile is reset, when AWVALID,
   WVALID or ARVALID appears while wait_ack is low, or when wake rises. A
   fall before wait_ack rises cancels the entry.
4. wake rises when the held read is answered while wait_req or wait_ack is
   high, and when the tile is reset or AWVALID, WVALID or ARVALID appears
   while wait_ack is high.
5. The controller restarts the core clock whenever wake is high or wait_req
   is low, and then drops wait_ack.
6. wake stays high while wait_ack is high. If the held read was answered
   while wait_req, wait_ack or wake was high, wake also stays high until that
   read's R handshake. Otherwise it falls in the cycle after wait_ack falls.
7. While wait_ack is high the port is frozen: AWREADY, WREADY and ARREADY
   are low, and BVALID and RVALID are not raised. A VALID output that was
   already high stays high until its handshake, as AXI requires, so the held
   read's RVALID, once raised, stays high until RREADY.

wait_req and wake are registered, so each change above is seen in the cycle
after its cause. Together these rules cover a completion at any point of the
entry, including a wake-all that arrives between wait_req and wait_ack. A
controller that raises wait_ack after wait_req has already fallen finds wake
high or wait_req low, so it leaves the clock running and drops wait_ack
again. A core that is woken by its own AXI traffic finds its WAIT read still
held once wait_ack falls, and the tile may request the gate again.

After a tile reset that met wait_ack high, wake stays high until wait_ack
falls, and the held read is dropped with the rest of the port.

CHI far-atomic completer port
=============================

Every home slice has a completer port of its own on the chip's coherent
interconnect. The port is an AMBA CHI subordinate node (SN-F) for the 16 KiB
of sync memory of its slice, as defined by the AMBA CHI Architecture
Specification, Issue F.b, whose sections are cited below by number. The
system address map sends each slice's window to that slice's port, so a CHI
operation never crosses the mesh. The port executes far atomics, reads and
writes in the slice's AMO unit, in one serial order with the operations of
the tiles on the same words, and it sends every completion only after its
operation has executed.

The port runs on clk_i. Its link layer and tracker are reset by chi_rst_ni,
the interconnect's reset, and not by rst_ni, because the partner's link state
and credits survive a reset of the subsystem. A system whose interconnect
runs on another clock adds its own CHI clock-domain bridge.

Port signals
------------

The signals below exist once per slice, as arrays indexed by the slice
number. The flit types are type parameters of ``cmg_top`` (``chi_req_flit_t``,
``chi_rsp_flit_t`` and ``chi_dat_flit_t``, by default ``cmg_chi_req_flit_t``,
``cmg_chi_rsp_flit_t`` and ``cmg_chi_dat_flit_t`` of ``cmg_chi_pkg``). The port
has the four channels of a subordinate (section B13.6.2.1). It has no snoop
channel, no inbound response channel and no outbound request channel.

=====================  ===  =====  ======================================================
port                   dir  width  meaning
=====================  ===  =====  ======================================================
chi_rst_ni             in   1      reset of the port's link layer and tracker, active low
chi_node_id_i          in   11     the port's own node ID, a strap
chi_rxreq_flitpend_i   in   1      RXREQ flit pending (ignored)
chi_rxreq_flitv_i      in   1      RXREQ flit valid
chi_rxreq_flit_i       in   148    RXREQ flit, chi_req_flit_t
chi_rxreq_lcrdv_o      out  1      RXREQ L-credit to the partner
chi_rxdat_flitpend_i   in   1      RXDAT flit pending (ignored)
chi_rxdat_flitv_i      in   1      RXDAT flit valid
chi_rxdat_flit_i       in   388    RXDAT flit, chi_dat_flit_t
chi_rxdat_lcrdv_o      out  1      RXDAT L-credit to the partner
chi_txrsp_flitpend_o   out  1      TXRSP flit pending
chi_txrsp_flitv_o      out  1      TXRSP flit valid
chi_txrsp_flit_o       out  73     TXRSP flit, chi_rsp_flit_t
chi_txrsp_lcrdv_i      in   1      TXRSP L-credit from the partner
chi_txdat_flitpend_o   out  1      TXDAT flit pending
chi_txdat_flitv_o      out  1      TXDAT flit valid
chi_txdat_flit_o       out  388    TXDAT flit, chi_dat_flit_t
chi_txdat_lcrdv_i      in   1      TXDAT L-credit from the partner
chi_rxlinkactivereq_i  in   1      the partner asks to activate the receive link
chi_rxlinkactiveack_o  out  1      the port acknowledges it
chi_txlinkactivereq_o  out  1      the port asks to activate the transmit link
chi_txlinkactiveack_i  in   1      the partner acknowledges it
chi_rxsactive_i        in   1      the partner has transactions in progress (ignored)
chi_txsactive_o        out  1      the port has transactions in progress
=====================  ===  =====  ======================================================

Every input is sampled at the rising edge of clk_i, and every output is
driven from a flop. The control outputs listed under chi_rst_ni alone are
also gated by the reset, so they fall with chi_rst_ni. chi_rst_ni is
asserted asynchronously and released through two synchronizer stages. chi_node_id_i must not change while
chi_rst_ni is high. The port does not act on the three inputs marked
ignored.

Flit formats
------------

The flits have a node ID width of 11 bits, a request address of 48 bits and
a data width of 256 bits. Poison is present, one bit per 64 data bits.
DataCheck, RSVDC, MPAM and the request's PBHA field are absent. The fields
are listed from bit 0 upward in the order of section B13.9, and fields that
share one position there share a row. A flit whose opcode is zero is a link
flit and only returns an L-credit (section B13.11). The port ignores every
field of a received link flit except its opcode, and it sends link flits
with every other field zero.

The request flit is 148 bits:

=========  ========================================  ====================================================
bits       field                                     use in the port
=========  ========================================  ====================================================
[3:0]      QoS                                       copied into every response and data flit
[14:4]     TgtID                                     ignored
[25:15]    SrcID                                     target of the responses, see below
[37:26]    TxnID                                     transaction ID of the responses, see below
[48:38]    ReturnNID, StashNID, SLCRepHint           ReturnNID, target of direct responses
[49]       Endian, StashNIDValid, Deep               Endian of an atomic, 1 = big-endian
[61:50]    ReturnTxnID, StashLPID                    ReturnTxnID, transaction ID of direct responses
[68:62]    Opcode                                    see requests
[71:69]    Size                                      2^Size bytes, 7 reserved
[119:72]   Addr                                      see address window
[120]      NS                                        ignored
[121]      NSE                                       ignored
[122]      LikelyShared                              ignored
[123]      AllowRetry                                ignored, the port never sends RetryAck
[125:124]  Order                                     a ReadNoSnp or ReadNoSnpSep with Order not zero gets
                                                     ReadReceipt
[129:126]  PCrdType                                  ignored
[133:130]  MemAttr                                   ignored
[134]      SnpAttr, DoDWT                            DoDWT of a WriteNoSnp or combined write request
[142:135]  PGroupID, StashGroupID, TagGroupID, LPID  PGroupID, returned in Persist
[143]      Excl, SnoopMe, CAH                        ignored
[144]      ExpCompAck                                ignored
[146:145]  TagOp                                     ignored
[147]      TraceTag                                  copied into every response and data flit
=========  ========================================  ====================================================

The response flit is 73 bits:

=======  ========================================  ============================================
bits     field                                     value sent
=======  ========================================  ============================================
[3:0]    QoS                                       the request's QoS
[14:4]   TgtID                                     see the table of response targets
[25:15]  SrcID                                     chi_node_id_i
[37:26]  TxnID                                     see the table of response targets
[42:38]  Opcode                                    0x4 Comp, 0x6 DBIDResp, 0x8 ReadReceipt, 0xC
                                                   Persist, 0x14 CompCMO, 0x0 link flit
[44:43]  RespErr                                   0 OK, 2 DERR or 3 NDERR
[47:45]  Resp                                      zero
[50:48]  FwdState, DataPull                        zero
[53:51]  CBusy                                     zero
[65:54]  DBID, PGroupID, StashGroupID, TagGroupID  see the table of response targets
[69:66]  PCrdType                                  zero
[71:70]  TagOp                                     zero
[72]     TraceTag                                  the request's TraceTag
=======  ========================================  ============================================

The data flit is 388 bits, on RXDAT and on TXDAT:

=========  ==============================  ==============================  ==============================
bits       field                           RXDAT (write data)              TXDAT (read data)
=========  ==============================  ==============================  ==============================
[3:0]      QoS                             ignored                         the request's QoS
[14:4]     TgtID                           ignored                         ReturnNID
[25:15]    SrcID                           ignored                         chi_node_id_i
[37:26]    TxnID                           bits [4:0] name the entry,      ReturnTxnID
                                           [11:5] ignored
[48:38]    HomeNID, PBHA                   ignored                         the request's SrcID
[52:49]    Opcode                          0x7 WriteDataCancel, 0x0 link   0x4 CompData, 0xB DataSepResp,
                                           flit, any other is write data   0x0 link flit
[54:53]    RespErr                         DERR or NDERR counts as poison  0 OK, 2 DERR or 3 NDERR
[57:55]    Resp                            ignored                         0b010 (UC) for reads, 0b000
                                                                           (I) for atomics
[62:58]    DataSource, FwdState, DataPull  ignored                         zero
[65:63]    CBusy                           ignored                         zero
[77:66]    DBID                            ignored                         the request's TxnID
[79:78]    CCID                            ignored                         Addr[5:4]
[81:80]    DataID                          ignored                         0b00 or 0b10, see below
[83:82]    TagOp                           ignored                         zero
[91:84]    Tag                             ignored                         zero
[93:92]    TU                              ignored                         zero
[94]       TraceTag                        ignored                         the request's TraceTag
[95]       CAH                             ignored                         zero
[127:96]   BE                              byte enables of a write         all ones
[383:128]  Data                            data bytes                      data bytes
[387:384]  Poison                          see poisoned data               see errors
=========  ==============================  ==============================  ==============================

Byte b of a data flit is Data[8b+7:8b], with enable BE[b] and poison bit
Poison[b/8]. A flit with DataID 0b00 carries bytes 0 to 31 of the 64-byte
line named by Addr[47:6], and a flit with DataID 0b10 bytes 32 to 63, every
byte in its own address lane (section B2.8.4). The 8-byte word at Addr
therefore lies in the flit with DataID {Addr[5], 0}, in bytes 8 Addr[4:3] to
8 Addr[4:3] + 7 under Poison bit Addr[4:3].

The port uses these opcodes (REQ opcodes have 7 bits):

==================================  ============================  =======================================
code                                request                       port
==================================  ============================  =======================================
0x00                                ReqLCrdReturn                 link flit
0x04                                ReadNoSnp                     supported
0x05                                PCrdReturn                    taken, no response
0x08                                CleanShared                   supported, nothing to do
0x09                                CleanInvalid                  supported, nothing to do
0x0A                                MakeInvalid                   supported, nothing to do
0x11                                ReadNoSnpSep                  refused
0x13                                CleanSharedPersistSep         supported, nothing to do
0x1C                                WriteNoSnpPtl                 supported
0x1D                                WriteNoSnpFull                refused
0x27                                CleanSharedPersist            supported, nothing to do
0x28 to 0x2F                        AtomicStore                   supported, Opcode[2:0] is the operation
0x30 to 0x37                        AtomicLoad                    supported, Opcode[2:0] is the operation
0x38                                AtomicSwap                    supported
0x39                                AtomicCompare                 supported
0x3A                                PrefetchTgt                   taken, no response
0x44                                WriteNoSnpZero                refused
0x4D                                CleanInvalidPoPA              supported, nothing to do
0x4E                                WriteNoSnpDef                 refused
0x50, 0x51, 0x60, 0x61, 0x70, 0x71  WriteNoSnpFullCleanSh,        refused
                                    WriteNoSnpFullCleanInv,
                                    WriteNoSnpPtlCleanSh,
                                    WriteNoSnpPtlCleanInv,
                                    WriteNoSnpPtlCleanInvPoPA,
                                    WriteNoSnpFullCleanInvPoPA
0x52, 0x62                          WriteNoSnpFullCleanShPerSep,  refused
                                    WriteNoSnpPtlCleanShPerSep
any other                                                         refused
==================================  ============================  =======================================

The atomic operation in Opcode[2:0] is 0 ADD, 1 CLR, 2 EOR, 3 SET, 4 SMAX,
5 SMIN, 6 UMAX and 7 UMIN.

Address window
--------------

=========  =====================================================
Addr bits  meaning
=========  =====================================================
[13:0]     byte within the slice's sync memory
[16:14]    slice, as in the sync address space
[18:17]    wake alias, 0 none, 1 wake-one, 2 wake-all, 3 refused
[47:19]    ignored
=========  =====================================================

The system address map routes on the window base and bits [16:14], so all
four aliases of a word reach the same port. A request whose bits [16:14]
name another slice is refused, and so is one with alias 3. The window must
be mapped as Device memory. The port takes no account of MemAttr, NS, NSE or
the window base, so a window can sit at any base aligned to 512 KiB. A word
is named by Addr[13:3] exactly as a tile's sync address names it, so at a
preset with fewer sync words the aliasing of the sync address space applies
here too.

Requests
--------

The supported requests below execute in the AMO unit, except those marked
with nothing to do, which complete without touching memory. Sizes are in
bytes.

=======================  ==========  ==============================  ============================
request                  Size        executed as                     responses
=======================  ==========  ==============================  ============================
AtomicStore              4, 8        ADD, AND with the complemented  DBIDResp, data in, Comp
                                     operand (CLR), XOR (EOR), OR
                                     (SET), SMAX, SMIN, UMAX, UMIN
AtomicLoad               4, 8        as AtomicStore                  DBIDResp, data in, CompData
                                                                     with the old value
AtomicSwap               4, 8        SWAP                            DBIDResp, data in, CompData
                                                                     with the old value
AtomicCompare            8, 16       CAS of Size/2 bytes             DBIDResp, data in, CompData
                                                                     with the old value
ReadNoSnp                1, 2, 4, 8  LOAD of the 8-byte word         ReadReceipt if Order is not
                                                                     zero, CompData with the word
WriteNoSnpPtl            1, 2, 4, 8  masked store of the enabled     DBIDResp, data in, Comp
                                     bytes
CleanShared,             any         nothing to do                   Comp
CleanSharedPersist,
CleanInvalid,
CleanInvalidPoPA,
MakeInvalid
CleanSharedPersistSep    any         nothing to do                   Comp, Persist
PrefetchTgt, PCrdReturn  any         nothing to do                   none
=======================  ==========  ==============================  ============================

"Data in" is one data flit. An atomic must have Addr aligned to Size, and
AtomicCompare to Size/2 (section B2.8.5.2). ReadNoSnp and WriteNoSnpPtl take
any address, and because Size is at most 8 the bytes they access, from Addr
up to the next Size boundary (section B2.8.2), always lie in one word.
Every response of a supported request carries RespErr OK, except in the
cases under errors below. The port has no exclusive monitor and never
answers EXOK. It executes a ReadNoSnp or WriteNoSnpPtl with Excl set as an
ordinary access, and its OK reports an exclusive failure, after which the
write updates the location as section B6.3.4 sets out for a subordinate
without exclusive support. MTE is not supported. TagOp, Tag and TU of requests and
write data are ignored, and no TagMatch is sent, so a partner must not send
TagOp Match.

Atomics and writes take their data from the flit with DataID {Addr[5], 0},
in the address lanes of the request's bytes (for an atomic, the Size bytes
at Addr). AtomicCompare carries the compare value at Addr and the swap value
in the other half of the Size-aligned window, whose address has bit
log2(Size/2) of Addr inverted. The compared bytes take the swap value when
they equal the compare value. WriteNoSnpPtl writes the bytes whose BE bit is
set within the window from Addr to the next Size boundary, and ignores BE
bits outside it. A WriteNoSnpPtl with no enabled byte in the window executes
like any other and changes no byte.

CompData is one flit with DataID {Addr[5], 0}. It carries the 8-byte word in
its lanes for ReadNoSnp, the old Size bytes at Addr for AtomicLoad and
AtomicSwap, and the old Size/2 bytes at Addr for AtomicCompare. Its other
data bytes are zero, and BE is all ones.

Endian
~~~~~~

Data bytes stay in their address lanes in both endians (section B2.8.5.3).
With Endian set, ADD, SMAX, SMIN, UMAX and UMIN read the Size bytes at Addr
and the operand as big-endian numbers, the byte at the lowest address being
the most significant, and store the result in the same order. CLR, EOR, SET,
AtomicSwap and AtomicCompare act on bytes and are the same in both endians.
The old value in CompData is the stored bytes as they were, in either
endian. Endian is ignored on other requests. For example, memory bytes
00 00 00 FF at Addr to Addr + 3 and operand bytes 00 00 00 01 give
00 00 01 00 for a big-endian 4-byte AtomicLoad ADD and 00 00 00 00 for a
little-endian one, and both return 00 00 00 FF.

Wake
~~~~

An atomic or a WriteNoSnpPtl that changes the value of the bytes it writes
wakes waiters on the word as a tile's AMO does, with the wake mode of its
alias. Wake-one wakes the oldest waiter whose bytes overlap the bytes
written, and wake-all every such waiter. The bytes written are the half of
the word at Addr for a 4-byte atomic or an 8-byte AtomicCompare, the whole
word for an 8-byte atomic or a 16-byte AtomicCompare, and for WriteNoSnpPtl
each half of the word that holds an enabled byte. A ReadNoSnp, a request
that is not executed and a request that fails wake nobody.

Errors
~~~~~~

A refused request touches nothing and is logged. A request is refused for
the first of these reasons that applies, which the log record names:

1. its opcode is not supported,
2. its Size is not one of those in the table, or an atomic's Addr is not
   aligned as required,
3. its alias is 3,
4. its Addr[16:14] name another slice.

PrefetchTgt and PCrdReturn are never refused. A refused request still gets
every response that its opcode calls for, with NDERR in each completion and
OK in DBIDResp and ReadReceipt, and every data flit of it is accepted and
dropped. A data transfer of n bytes takes two flits when n is 64 (Size 6),
and one flit otherwise. The port counts two flits for the reserved Size 7.

============================================  ========================================
refused request                               responses
============================================  ========================================
AtomicStore                                   DBIDResp, data in, Comp
AtomicLoad, AtomicSwap, AtomicCompare         DBIDResp, data in, CompData in one flit
ReadNoSnp                                     ReadReceipt if Order is not zero,
                                              CompData in the flits that Size gives
ReadNoSnpSep                                  ReadReceipt if Order is not zero,
                                              DataSepResp in the flits that Size gives
WriteNoSnpPtl, WriteNoSnpFull, WriteNoSnpDef  DBIDResp, data in, Comp
WriteNoSnpZero                                DBIDResp, Comp
WriteNoSnpFullCleanSh,                        DBIDResp, data in, Comp, CompCMO
WriteNoSnpFullCleanInv,
WriteNoSnpPtlCleanSh, WriteNoSnpPtlCleanInv,
WriteNoSnpPtlCleanInvPoPA,
WriteNoSnpFullCleanInvPoPA
WriteNoSnpFullCleanShPerSep,                  DBIDResp, data in, Comp, CompCMO,
WriteNoSnpPtlCleanShPerSep                    Persist
CleanShared, CleanSharedPersist,              Comp
CleanInvalid, CleanInvalidPoPA, MakeInvalid
CleanSharedPersistSep                         Comp, Persist
any other opcode                              Comp
============================================  ========================================

The last row covers the opcodes that a Home never sends to a Subordinate
(section B2.3.9) and the reserved codes. The port expects no data flit for
them, whatever data their opcode carries elsewhere.

A double-bit error in the word leaves it unchanged, writes nothing and wakes
nobody, exactly as for a tile's AMO. An operation that follows on the same
word before the failed one would have written it fails the same way.
A ReadNoSnp of such a word gets CompData with RespErr DERR, zero data and
Poison bit Addr[4:3] set. An atomic or a WriteNoSnpPtl has not completed,
so its completion carries NDERR, as the AMBA CHI Architecture
Specification, Issue F.b, section B9.1.4.4 requires of an atomic that is
not able to complete: CompData with NDERR, zero data and the same Poison
bit for AtomicLoad, AtomicSwap and AtomicCompare, and Comp with NDERR for
AtomicStore and WriteNoSnpPtl. A single-bit error is corrected and written
back, and the request completes normally. The word keeps failing until the
next rst_ni, because nothing rewrites it, not even a WriteNoSnpPtl with
every byte enabled.

Write data counts as poisoned when a data flit of the request has RespErr
DERR or NDERR, when a Poison bit is set for a 64-bit chunk that holds a byte
the request would use (an enabled byte of a WriteNoSnpPtl, any byte of an
atomic's window), or when an atomic's data flit is WriteDataCancel. Such a
request is not executed, its completion carries NDERR, and it is logged. A
WriteNoSnpPtl whose data flit is WriteDataCancel is not executed either,
and its Comp carries OK.

Response targets
~~~~~~~~~~~~~~~~

Direct data and write transfers are honoured as section B2.4.10 and section
B3.3.2 set out for a subordinate. ``entry`` is the 5-bit index of the
request's tracker entry, zero-extended to 12 bits.

====================================  =========  ===========  ==========================
response                              TgtID      TxnID        DBID
====================================  =========  ===========  ==========================
DBIDResp of a WriteNoSnp or combined  ReturnNID  ReturnTxnID  entry
write request with DoDWT set
DBIDResp of any other request         SrcID      TxnID        entry
ReadReceipt                           SrcID      TxnID        zero
Comp, CompCMO                         SrcID      TxnID        entry
Persist                               ReturnNID  zero         {4'b0, PGroupID}
CompData, DataSepResp                 ReturnNID  ReturnTxnID  TxnID, and HomeNID = SrcID
====================================  =========  ===========  ==========================

Write data is matched to its request by TxnID[4:0] alone, which is the DBID
that DBIDResp gave. The data flits of a direct write come from the original
requester and are taken like any other.

Order and completion
--------------------

Every request takes one of the port's tracker entries (CHI entries in the
preset table) in the order in which the REQ flits arrive at RXREQ, which is
the request order. It takes the lowest-numbered free entry, and holds it
from its REQ flit until its last response flit has been sent and its last
data flit has arrived. A PrefetchTgt or PCrdReturn frees its entry when it
passes the issue point. DBIDResp and ReadReceipt are sent at once. Requests
then pass one issue point in request order, each once every data flit it
needs has arrived (a request without data at once). An executed request
enters the AMO unit there, and the others complete there. The serial order
at a word therefore follows the request order, even when write data arrives
in another order. A completion is sent only after its operation has
executed, never combined with DBIDResp, so a write needs two TXRSP flits.
The DBIDResp or ReadReceipt of a request leaves before any other response of
it on either channel, and its other TXRSP responses leave in the order of
the tables above.

Left free are the order between responses of different requests, and which
of a waiting DBIDResp and a waiting completion goes first on TXRSP, except
that neither waits for more than one flit of the other. The serial order of
executed requests is fixed by the issue point alone.

Where CHI and tile operations meet
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - requests
     - outcome
   * - A CHI operation and a tile's AMO or WAIT on one word
     - Order free. Results equal one serial order, in which each sees the value that the previous one wrote, as for two tiles.
   * - A tile operation launched after a CHI completion
     - A tile's AMO or WAIT_ADDR whose launch W beat is accepted after the cycle in which the CHI request's Comp or CompData is at the port is executed after that CHI operation.
   * - A CHI request after a tile's AMO has completed
     - A CHI request whose REQ flit arrives after the tile's STATUS or WAIT read has returned the AMO's final code is executed after that AMO.
   * - A CHI write and a recorded WAIT on its bytes
     - A CHI atomic or WriteNoSnpPtl that changes the bytes wakes the waiter by its alias, as a tile's AMO with that wake mode would.
   * - Two CHI requests on one word
     - Executed in the order of their REQ flits, whatever the order of their data.
   * - ECC_CTRL arm and a CHI write of ECC_ADDR
     - The injection goes to the first write of the word that the home executes after the arm reaches it, from a tile or from the port.
   * - A tile reset and CHI operations
     - No effect on the CHI operations.

Link layer
----------

The port follows the L-credit flow control, activation and deactivation of
section B14, in both directions. On RXREQ it keeps at most 15 L-credits
outstanding at the partner, the maximum of section B14.2.1, and never more
than the tracker entries that are free and not yet promised to an earlier
credit. So every REQ flit that the partner sends with a credit finds a free
entry, and the port never sends RetryAck. REQ credits also wait after either
reset, as described under port resets. On RXDAT it keeps 15 credits out and
returns each one no later than two cycles after the flit that used it,
whatever the state of the tracker, because every data flit has its entry's
slot waiting. A data flit whose entry expects no more data is dropped, and
its credit is returned all the same. A link flit on RXREQ or RXDAT hands its
credit back to the port. On TXRSP and TXDAT the port sends a flit only with
a credit from the partner, and it can hold up to 15 of each.

The transmit link follows the receive link. When chi_rxlinkactivereq_i
rises with both links in STOP, the port raises chi_txlinkactivereq_o and
chi_rxlinkactiveack_o together no later than 2 cycles after it, and starts
sending RXREQ and RXDAT credits in the cycle after. When
chi_rxlinkactivereq_i falls, the port sends no credit from the second cycle
after, lowers chi_txlinkactivereq_o once the transmit link is in RUN, and
lowers chi_rxlinkactiveack_o once the partner has returned every RXREQ and
RXDAT credit. The port never starts a deactivation on its own. Its outputs
keep the order that section B14.6.3.4 requires. chi_rxlinkactiveack_o rises
only while chi_txlinkactivereq_o is high or in the cycle in which it rises,
and falls only while chi_txlinkactivereq_o is low. chi_txlinkactivereq_o
rises only while chi_rxlinkactiveack_o and chi_txlinkactiveack_i are low,
and falls only while chi_rxlinkactiveack_o is high. Requests and data that
arrive while the receive link is in DEACTIVATE are served as in RUN.
An activation that the partner starts while the transmit link is still
deactivating is therefore acknowledged once that link has reached STOP.

While chi_txlinkactivereq_o is low the port sends only link flits. It
returns every TXRSP and TXDAT credit it holds by link flits, one per cycle
on each channel, including credits that arrive during the deactivation. A
port that still owes a response flit when its transmit link reaches STOP
raises chi_txlinkactivereq_o again at once, but not before
chi_rxlinkactiveack_o is low, and sends the flit once the link is in RUN.

chi_txsactive_o is high in every cycle from the second cycle after a
protocol flit arrives at RXREQ up to the cycle in which the last response flit of every
request is at the pins and its last data flit has arrived, and it falls no
later than 2 cycles after that. chi_rxsactive_i is ignored, and
the port answers an activation at once in any case. The port raises
chi_txrsp_flitpend_o and chi_txdat_flitpend_o in the cycle before every
cycle with a flit on that channel, and may raise them in other cycles. It
ignores the pending inputs of its receive channels.

Port resets
-----------

No response for a request from before a reset of either kind reaches the
partner after it, and no answer of the AMO unit for such a request is taken
by a tracker entry allocated after it. rst_ni empties the AMO unit, and
after chi_rst_ni the port sends no REQ credit until the AMO unit has
drained, as described under chi_rst_ni alone. The port makes no assumption
about how long the AMO unit holds an operation.

Every operation that the port issues to the AMO unit also carries a 3-bit
generation, which a reset of either kind advances. An answer is dropped
when its generation is not the port's current one or when its entry is not
waiting for an answer. The generation is a second check, and the wait after
chi_rst_ni keeps old answers from new entries even when it has wrapped.

chi_rst_ni alone
~~~~~~~~~~~~~~~~

While chi_rst_ni is low, and until its synchronized copy has ended, every
control output of the slice's port (each LCRDV, FLITPEND and FLITV,
chi_txlinkactivereq_o, chi_rxlinkactiveack_o and chi_txsactive_o) is low,
so the port accepts no flit and issues no credit. The flit outputs are not
reset and carry no meaning while their FLITV is low. Its tracker and link
layer are cleared at the second or third rising edge after chi_rst_ni falls
(through the synchronizer), never between edges, and both links are in STOP
afterwards. Until then the port keeps running behind its gated outputs, so
it can still issue an operation to the AMO unit, and a completion it sends
then never reaches the pins. The slice keeps serving the mesh. An operation
that the port issued to the AMO unit before it was cleared still executes,
wakes its waiters and is counted in CHI_OP, and its answer is dropped.

The slice counts the CHI operations inside its AMO unit, one up when the
slice takes an operation from the port and one down when the unit's answer
to it leaves, and gives the port a level that is high while the count is
zero. The count is reset with the AMO unit by rst_ni, and chi_rst_ni leaves
it as it is. After chi_rst_ni the port sends no REQ credit until it has seen
that level high. The partner holds no REQ credit after the reset, so no new
CHI operation enters the AMO unit in the meantime, and the level rises once
every operation from before the reset has left.

A partner that raises chi_rxlinkactivereq_i in the first cycle after
chi_rst_ni rises, or holds it high from the reset, is acknowledged by the
fifth cycle after chi_rst_ni rises at the latest, counting as for rst_ni
below. The link then runs normally, and its first REQ credit waits for the
level as above. The first request it carries is served like any other.

rst_ni alone at the port
~~~~~~~~~~~~~~~~~~~~~~~~

The link stays as it is, and every request still gets its full CHI
structure. The port issues no REQ credit from the third cycle after rst_ni
falls until its slice's sync memory has been zeroed, and resumes once the
zeroing has ended. Requests keep arriving with the credits that the partner
held. The partner's DAT credits are returned as always.

A request whose REQ flit arrives while rst_ni is low, or in one of the first
three cycles after it rises, is completed with NDERR without touching
memory. It still gets DBIDResp or ReadReceipt, its data flits are accepted,
and it completes when it passes the issue point. A request that had not
completed when rst_ni fell gets either its normal completion or the same
NDERR completion, depending on whether its operation had executed. A
request that arrives later waits at the issue point until the zeroing has
ended and then executes normally. A request completed with NDERR because of
rst_ni is neither logged nor counted, even one that would have been refused.
Because rst_ni empties the AMO unit and resets its count of CHI operations,
it also ends a wait for the AMO unit that a chi_rst_ni started. The AMO unit
is cleared at the second or third rising edge after rst_ni falls, never
between edges, and the port takes no answer from the AMO unit once its own
synchronized copy of rst_ni is active.

The first cycle after rst_ni rises is the first cycle at whose end rst_ni
is sampled high, and it counts as cycle one of the three above.

Counters and error records
--------------------------

Each slice counts its CHI requests in CHI_OP and CHI_ERR (see the APB
registers). CHI_OP counts the requests that reached the AMO unit, whether
they complete with OK or with an error from an uncorrectable word. CHI_ERR
counts the requests whose completion carries DERR or NDERR, once per
request. Tile AMOs are counted in AMO only, and CHI operations in CHI_OP
only. An operation that executed before a chi_rst_ni is counted in CHI_OP
although its completion is never sent.

A request is counted from the cycle given below, and an APB read whose
setup phase falls in that cycle or later returns the new count. CHI_OP
counts a request no later than the cycle after the one in which the first
flit of its completion is valid at the pins. CHI_ERR counts at most one
request per cycle. It counts a request in the third cycle after the one in
which the last flit of its completion is valid at the pins (the request's
last Comp, CompCMO or Persist on TXRSP, or its last CompData or DataSepResp
flit on TXDAT), or in the cycle after the request counted before it,
whichever is later. When a Comp and a CompData that both carry an error
leave in one cycle, one of the two requests is therefore counted in the
third cycle after it and the other in the fourth. chi_rst_ni discards the
requests that wait in this way, so CHI_ERR may miss a request that would be
counted later than the third cycle when chi_rst_ni is asserted after its
completion has left and before it is counted. A request whose completion
leaves in the cycles between the fall of chi_rst_ni and the clearing of the
port is counted, and a ChiRefused record produced then is logged, although
the completion's flits do not reach the pins.

The port logs a ChiRefused record for every refused request and for every
request with poisoned write data. Its slice field is the port's slice, its
tile field is zero and its addr field is set as follows:

=========  ============================================================
addr bits  meaning
=========  ============================================================
[18:0]     Addr[18:0] of the request
[25:19]    opcode of the request
[29:26]    reason, 1 to 4 as listed under errors, 5 poisoned write data
[39:30]    zero
=========  ============================================================

The AMO unit logs the ECC events of a CHI operation as ChiEccCorrected and
ChiEccFatal, with the sync byte address and tile zero, where a tile's
operation logs EccCorrected and EccFatal.

Protocol model
--------------

The port's messages are modelled in Murphi, one message at a time, against
a partner that sends ReadNoSnp, WriteNoSnpPtl, AtomicStore ADD and
AtomicLoad ADD to one word and ReadNoSnp to alias 3. The model has 3 tracker
entries, 2 REQ credits, one credit on each other channel, one tile operation
on the same word and a generation of 1 bit. Its AMO unit holds an operation
for any number of steps. It checks the credit counts and that REQ credits
never exceed the free entries, activation and deactivation with every
credit returned, the responses of every transaction, that every completion
follows the execution of its request, that the word is changed in request
order and equals a reference, that no answer from before a reset is taken
by an entry taken after it, freedom from deadlock, and that every
transaction can complete. It was run with 2 requests and one pulse of each
reset, with 3 requests that fill the tracker, and with 3 requests around
two pulses of chi_rst_ni, which wrap the generation while an operation from
before both is still in the AMO unit. No run found an error.

The model's writer had to fix the points below, and this specification keeps
them:

* REQ credits go out only in receive RUN, outside the subsystem reset and
  the zeroing after it, after chi_rst_ni only once the AMO unit holds no CHI
  operation from before it, and never more than the free entries allow. DAT
  credits are tied to nothing but their limit.
* The four LINKACTIVE outputs keep the order of section B14.6.3.4, the
  transmit link follows the receive link in both directions, only link
  flits leave in transmit DEACTIVATE, and a port that owes responses
  activates its transmit link again once both links are in STOP.
* Requests and data that arrive during a deactivation are served.
* A request takes the lowest-numbered free entry, and entries pass the
  issue point strictly in request order, so an entry whose data is present
  waits behind an older one whose data is not. A refused request completes
  there without entering the AMO unit.
* A completion leaves only after the operation's answer, the request's
  DBIDResp and all its data, and it frees the entry.
* The port keeps one generation, not one per entry, and takes an answer only
  for an entry that is waiting for one and only with the current generation.
* Under rst_ni alone an entry whose operation has not executed completes
  with NDERR after its DBIDResp and data, and one whose operation executed
  completes normally. A request that arrives while rst_ni is low or in the
  first three cycles after it completes with NDERR, and one that arrives
  during the zeroing waits and executes. Under chi_rst_ni alone the
  operations already issued still execute, and their answers are dropped.

With a tag kept per entry the model found that an entry freed and taken
again, twice or through a refused request, meets the answer of an
operation from before chi_rst_ni that is still in the AMO unit. That is the
reason for the credit rule after chi_rst_ni. With the rule and without the
generation check the model found no error, and without the rule a wrapped
generation let the old answer through.

The model leaves out cycle timing, FLITPEND and SACTIVE, the issue register,
the AMO unit's pipeline, bypass and ECC, and it has credits arrive in the
cycle they are sent. Refused requests other than a ReadNoSnp to alias 3,
cache maintenance, ReadReceipt, direct transfers, DataSepResp, poison and
DERR, Endian, wake modes and byte masks are not in it.

Bounds
------

The bounds below hold at zero load and are measured at the port's pins. A
bound of n cycles means that the output flit is valid in the n-th cycle
after the cycle in which the input flit is valid. Zero load means
that the tracker holds no other request, that the transmit link is in RUN
with a credit for the channel, that no mesh request reaches the slice's AMO
unit, that no earlier operation on the same word is in the AMO unit and
that the sync memory has been zeroed. The partner's turnaround is at most 4
cycles when it returns every TXRSP and TXDAT credit no later than 4 cycles
after the flit, sends every data flit no later than 4 cycles after its
DBIDResp, and uses a new RXREQ credit no later than 4 cycles after it
arrives.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - path
     - measured
     - bound
   * - request to DBIDResp or ReadReceipt
     - From the cycle in which the REQ flit is valid at RXREQ to the cycle in which its DBIDResp or ReadReceipt is valid at TXRSP.
     - 3 cycles
   * - data to completion
     - From the cycle in which the last data flit of a request is valid at RXDAT to the cycle in which its Comp is valid at TXRSP or its first CompData flit at TXDAT.
     - 12 cycles
   * - request without data to completion
     - From the cycle in which a ReadNoSnp or a cache maintenance REQ flit is valid at RXREQ to the cycle in which its CompData or Comp is valid.
     - 12 cycles
   * - throughput, distinct words, requests that return data
     - AtomicLoad, AtomicSwap, AtomicCompare and ReadNoSnp completed per cycle at one port in a steady stream, with a partner turnaround of at most 4 cycles.
     - 1 per cycle
   * - throughput, distinct words, writes
     - WriteNoSnpPtl and AtomicStore completed per cycle, as above. Each needs two TXRSP flits.
     - 1 per 2 cycles
   * - throughput, one word
     - Executed requests of any kind on one word completed per cycle, as above.
     - 1 per 2 cycles
   * - CHI and mesh on one slice
     - The rate of each source while tiles keep the slice's AMO unit busy with AMOs and the port with requests, as above.
     - at least half of its own rate above


Resets
======

rst_ni alone
------------

rst_ni resets the whole subsystem, every tile and slice and the APB block,
except the link layer and tracker of each CHI port, which chi_rst_ni resets.
While it is low, and until its synchronized copy has ended, every AXI READY
and VALID output, PREADY, wait_req_o, wake_o and irq_o are low. Afterwards
every register reads its reset value (zero for ARG0, ARG1 and RESULT), every window is
IDLE and no lock, range, waiter or barrier exists. The lock tables are then
cleared by a 128-cycle sweep, and the sync memories are zeroed. An access
presented in the first cycle after rst_ni rises waits for READY and then
completes normally, and a request it launches waits at the home until the
clearing ends. INIT_STATUS shows when each clearing has ended. The AXI ports
keep every READY low for two cycles more, while the tile reset synchronizers
take up the level of tile_rst_ni.

tile_rst_ni alone
-----------------

A low tile_rst_ni resets tile t's front end: its AXI port, windows, page
registers and gate outputs. The tile's NEXT registers, its network node and
every slice keep running, so the locks that the tile held or waited for are
passed on. Two cycles after tile_rst_ni falls:

* every AXI READY of the tile is low, and open transfers are dropped without
  B or R,
* every window is IDLE with ARG0 and ARG1 zero, and answers to operations
  launched before the reset are dropped when they arrive,
* IRQ_STATUS and IRQ_ENABLE are cleared,
* wait_req falls, and if wait_ack is high, wake rises and stays high until
  wait_ack falls.

After a pulse of one cycle, an access presented in the first cycle after
tile_rst_ni rises is taken before the reset acts and dropped with the open
transfers.

The tile then runs its recovery sequence:

1. Every NEXT register holding a lock releases it as LOCK_REL would, to the
   known successor or by REL. Under the poison policy (RECOVERY bit 0) a
   writer's release carries poison. A reader's release never adds poison.
2. Every NEXT register waiting for a lock is abandoned. When its grant
   arrives it passes the lock on at once in the same way, so the tile leaves
   the middle of a queue without reordering the others. The lock it passes
   on keeps the poison mark of that grant, and under the poison policy a
   writer's carries poison in any case.
3. A NEXT register that was NACKed or is waiting out a NACK backoff is freed
   at once, because no grant will come.
4. A PURGE request goes to every slice. It follows every earlier request of
   the tile, and the slice removes the tile's range items and groups (every
   domain that loses a held or a waiting group gets a wake pass), waiter
   entries and barrier arrivals, then answers PURGE_DONE.

The AXI port accepts again once every PURGE_DONE has arrived, the
synchronized tile_rst_ni is high and every WAKE_RETURN that the tile owes
has been queued for sending. Until then READY stays low, so an access in the
first cycle after the reset ends is held off and then completes normally.
Operations launched before the reset may or may not have reached their
home. An AMO that reached it is executed, and its answer is dropped.

While the recovery sequence runs, the tile drops every answer to a window,
whatever generation its tag carries. Every such answer belongs to an
operation launched before the reset, because the port is closed and every
window is IDLE. Each of those answers comes from the slice that took the
operation's request, and that request left the tile ahead of the PURGE to
the same slice (same class, source and destination). The slice answers
PURGE_DONE only after every answer it has sent to the tile before acting on
the PURGE, and once the PURGE has removed the tile's entries no later answer
to those operations can arise. Responses from one slice to one tile arrive
in order, so every answer to an operation from before the reset reaches the
tile before the last PURGE_DONE. No answer can therefore arrive after the
port opens again, however many tile resets it has seen, and the 4-bit
generation in the tag is a second check rather than the only one. A
wake-one among the dropped answers goes back to its home as WAKE_RETURN, as
described under wait on address, and a wake-all is dropped.

A tile reset that begins while the recovery sequence of an earlier one runs
clears the front end again and extends that sequence without repeating it.
The closed port has let in nothing since the earlier reset that needs
releasing or purging, so every slice still gets one PURGE.

If tile_rst_ni is low when rst_ni ends, the AXI port of the tile stays closed
from the first cycle after rst_ni ends until three cycles after
tile_rst_ni rises. No recovery sequence runs, because rst_ni has left nothing
to release or purge. rst_ni overrides tile_rst_ni.

APB registers
=============

The APB4 port has a 12-bit byte address and 32-bit data. Every access
completes in its first ACCESS cycle, with PREADY high, except while rst_ni or
its synchronized copy is in reset, when PREADY is low. Byte lanes whose PSTRB
bit is low are not written. Undefined addresses, counters of slices beyond
the build and writes to read-only registers answer PSLVERR and change
nothing. Reads of write-only registers return zero with OKAY. Register bits
not listed read zero and ignore writes. PPROT is ignored.

=======  ==============  ======  ===========  =============================================
offset   name            access  reset        contents
=======  ==============  ======  ===========  =============================================
0x000    ID              RO      0x434D4753   identification
0x004    VERSION         RO      0x00000100   version
0x008    BUILD           RO      see below    [7:0] tiles, [11:8] mesh_x, [15:12] mesh_y,
                                              [19:16] slices
0x00C    INIT_STATUS     RO      0            [0] lock tables cleared, [1] sync memories zeroed
0x010    LEASE_LIMIT     RW      0            lease in cycles, 0 = off
0x014    RECOVERY        RW      0            [0] poison policy, 0 = release, 1 = poison
0x018    NACK_BACKOFF    RW      16           [15:0] cycles between a NACK and its retry
0x01C    ERR_TARGET      RW      0            [5:0] tile that gets the error interrupt
0x020    DOORBELL        WO      none         a write sets IRQ_STATUS.doorbell of tile [5:0]
0x024    ECC_ADDR        RW      0            [16:0] sync byte address to inject at
0x028    ECC_MASK_LO     RW      0            flip mask of data bits [31:0]
0x02C    ECC_MASK_HI     RW      0            flip mask of data bits [63:32]
0x030    ECC_CTRL        RW      0            [7:0] flip mask of the check bits, [31] arm
0x040    ERRLOG_STATUS   RO      0            [7:0] records held, [15:8] records dropped
0x044    ERRLOG_DATA0    RO      0            head record bits [31:0]
0x048    ERRLOG_DATA1    RO      0            head record bits [63:32]
0x04C    ERRLOG_POP      WO      none         any write removes the head record
0x080    COUNTER_CLEAR   WO      none         a 1 in bit s clears every counter of slice s
0x100    slice counters  RO      0            slice s at 0x100 + s * 0x40, table below
=======  ==============  ======  ===========  =============================================

BUILD reads 0x00024410 in the small build and 0x00088840 in the large build.
INIT_STATUS bit 0 rises once every slice has finished its lock-table sweep.
Bit 1 rises once every sync memory is zeroed. A DOORBELL write naming a tile
at or beyond the tile count has no effect, and so does an ERR_TARGET at or
beyond it, which leaves every error bit low.

ECC injection is armed by writing ECC_CTRL with bit 31 set. The next write of
the sync word at ECC_ADDR stores the data XOR the two data masks and the
check bits XOR ECC_CTRL[7:0], and bit 31 reads 0 from the cycle after that
write. Every executed operation other than LOAD, WAIT_ADDR and ReadNoSnp
writes the word, even when no byte changes, and so does the write-back of a
corrected word. One flipped bit gives a correctable error, two give an
uncorrectable one. A write of ECC_CTRL with PSTRB[3] set in the cycle in
which an injection is used keeps the value it writes to bit 31, so software
can arm the next injection at once. A write without PSTRB[3] leaves the bit
to be cleared.

Every queue lock and every range group that a window holds has a lease. While
LEASE_LIMIT holds a value L above 0, a lease expires at least L and at most
L + L/16 + 24 cycles after the first cycle in which the window reads
HOLDING. The expiry sets IRQ_STATUS.lease of the holding tile and logs one
LeaseExpired record with the holder as tile and the home slice as slice. The
record's addr is the lock address, or for a range group the window in bits
[11:8] and the global domain in bits [4:0]. Nothing else changes. The holder
keeps the lock or group, and its waiters keep waiting, because the holder's
core may still be writing the data the hold protects. A lease ends with its
hold and expires at most once. Each tile counts leases in steps of
L/16 + 1 cycles (L shifted right by 4, plus 1), so L ranges from 1 to
2^32 - 1 cycles with that resolution. A write that changes LEASE_LIMIT
restarts every running lease from the write, and LEASE_LIMIT 0 stops them
all.

The error log holds up to 16 records in arrival order. A record that arrives
while the log is full is dropped and counted in ERRLOG_STATUS[15:8], which
saturates at 255. A record that a slice drops because its own error queue is
full is counted there as well. Reading DATA0 and DATA1 of an empty log returns
zero, and a pop of an empty log has no effect. A record is 53 bits:

=======  ======  ===================================================
bits     field   meaning
=======  ======  ===================================================
[39:0]   addr    lock address, sync byte address of the 8-byte word
                 (bits [2:0] zero) for ECC records, or request fields
                 for ChiRefused (see the CHI port)
[42:40]  slice   slice that reported it
[48:43]  tile    tile concerned (for PoisonEvicted, the tile whose ACQ
                 evicted the entry), zero for the three CHI codes
[52:49]  code    1 PoisonEvicted, 2 EccCorrected, 3 EccFatal,
                 4 LeaseExpired, 5 WakeDropped, 6 ChiRefused,
                 7 ChiEccCorrected, 8 ChiEccFatal
=======  ======  ===================================================

Each slice has these counters, 32 bits, saturating at all ones and cleared
by COUNTER_CLEAR:

======  ==============  ======================================================
offset  name            counts
======  ==============  ======================================================
+0x00   ACQ             ACQs accepted by the home in either mode (granted or queued)
+0x04   ACQ_CONTENDED   ACQs that the home queued instead of granting them
                        on acceptance, in either mode
+0x08   RANGE_BLOCKED   range groups that had to wait
+0x0C   AMO             AMOs executed
+0x10   WAIT            WAIT requests executed, whatever their answer
+0x14   BARRIER         barrier episodes released
+0x18   WAIT_SUM_LO     sum of wait cycles, bits [31:0]
+0x1C   WAIT_SUM_HI     sum of wait cycles, bits [63:32]
+0x20   WAIT_MAX        largest wait in cycles
+0x24   ACQ_SHARED      shared ACQs accepted by the home (also counted in ACQ)
+0x28   DRAIN_GRANT     writers queued right behind a reader group, which the
                        home grants once that group has released
                        (reader-to-writer handoffs)
+0x2C   CHI_OP          CHI requests executed in the AMO unit
+0x30   CHI_ERR         CHI requests completed with DERR or NDERR
======  ==============  ======================================================

Offsets +0x34 to +0x3C of a slice's counters answer PSLVERR. The AMO counter
counts the AMOs of tiles only. What CHI_OP and CHI_ERR count is given under
the CHI port.

A reader that the home grants on acceptance looks at the ports like one
granted by the reader ahead of it, so ACQ_CONTENDED can be predicted exactly
only where the rules under queue order fix when each ACQ arrives relative to
the releases and ACTIVEs of its lock. A checker at the ports bounds it as
follows, counting only ACQs that are not NACKed:

* From below by the writers' ACQs that reached the home while another
  window held the lock or waited for it, plus the readers' ACQs that reached
  it while a writer held the lock or waited for it. A reader's ACQ that
  arrives while only readers hold or wait is left out, because the home
  grants it on acceptance when the group's ACTIVE has already arrived, even
  though a reader of that group still shows PENDING at the ports.
* From above by the ACQs that reached the home while the lock was not free.
  A lock is free when no window holds or waits for it, every REL of it has
  reached the home and so has its last group's ACTIVE.

The upper bound does not apply to a lock after a tile reset of a tile that
had a NEXT register on it (held, waiting or abandoned). The reset tile's
register stays in the queue without a window, so a later ACQ can be queued
behind it while the lock looks free at the ports. For exclusive-only traffic
ACQ_CONTENDED counts the ACQs forwarded to a tail, as in release 1.0.

A writer whose ACQ reaches the home after the REL of every reader of a group
and after the group's ACTIVE finds the lock free. It is granted on
acceptance and counts in neither ACQ_CONTENDED nor DRAIN_GRANT. A writer
whose ACQ arrives earlier is counted in both, even when every reader has
already released at the ports.

WAIT_SUM is one 64-bit counter that saturates as a whole, and WAIT_MAX
is the largest single wait. A read of WAIT_SUM_LO also stores the high half
of the same sum, and WAIT_SUM_HI of that slice returns the stored half until
the next read of WAIT_SUM_LO. Software reads WAIT_SUM_LO and then
WAIT_SUM_HI, and gets a sum that is never torn by traffic between the two
reads. The stored half reads zero after rst_ni and after COUNTER_CLEAR of
its slice. An event or wait that a slice reports as a COUNTER_CLEAR takes
effect falls either before the clear, and is cleared, or after it, and is
counted. Three kinds of wait are counted at the slice
that owns the object:

* A queue-lock wait is measured by the waiter, from its ACQ leaving the tile
  to its grant arriving. It is reported to the lock's home for each grant
  that the home did not make on accepting the ACQ, that is, for grants
  passed on by another tile and for those counted in DRAIN_GRANT. A grant
  made on acceptance, in either mode, is not counted, including that of a
  writer that finds the lock free after a reader group.
* A range group that had to wait counts the cycles from the decision that
  made it wait to the decision that granted it, measured at the home. A
  group granted at once, refused or purged is not counted.
* A wait on an address that was recorded counts the cycles from its record
  to its wake, measured at the home. A WAIT answered at once, with FULL, or
  purged is not counted.

Targets
=======

The targets are the customer's, and h is the hop count defined above. The
README gives the measured figures and the tests that measure them.

.. list-table::
   :header-rows: 1
   :widths: 20 60 20

   * - target
     - measured at the ports
     - limit
   * - uncontended acquire
     - From the edge at which the LOCK_ACQ W beat is accepted to the edge at which RVALID first rises for a WAIT read of that window issued right after, h from tile to home, with wait_ack_i low throughout.
     - 4h + 12 cycles
   * - handoff
     - From the edge at which the holder's LOCK_REL W beat is accepted to the edge at which wake_o of the next waiter (gated on a WAIT read) rises, h from holder to waiter, with no request for that lock reaching the home.
     - 2h + 10 cycles
   * - AMO throughput, distinct words
     - Operations completed per cycle at one slice, 8 tiles driving.
     - 1 per cycle
   * - AMO throughput, one word
     - Operations completed per cycle at one slice on one word, 8 tiles driving.
     - 1 per 2 cycles
   * - fairness
     - All tiles on one lock with a 20-cycle hold, in either mode. Each waiter is granted after at most this many handoffs, counted in groups as below, and the worst wait in cycles is printed.
     - tiles - 1 handoffs

The acquire and handoff targets hold at zero load. The AMO throughput test
states which tiles drive, because tiles at a home node share its router's
ejection port.

The fairness row counts the requests ahead of a waiter in groups. A writer
is one group, and readers queued one after another with no writer between
them are one group, so exclusive-only use counts one handoff per holder as
in release 1.0. In that test a tile has at most one request for the lock
at a time, so the home has queued at most tiles - 1 groups ahead of any
request when it accepts it.

At the ports a test counts the groups, other than the waiter's own, that are
first granted after the waiter's LOCK_ACQ W beat and still hold the lock, or
are not yet granted, 2h + 4 cycles after that beat (h from the waiter to the
home). A group holds from the grant of its first member to the LOCK_REL W
beat of its last, and readers granted with no writer granted between them
are one group. A group granted before the waiter was accepted ahead of it.
A group that held at the W beat is not counted, even if its tile then
acquires again and its new ACQ overtakes the waiter's on the mesh, because
only that new request was ahead at the home. At zero load the waiter's ACQ
arrives exactly 2h + 4 cycles after its W beat, so the count is at most the
groups queued ahead of it. Load that holds the waiter's ACQ back for longer
than another tile's whole hold and next acquire can raise the count above
that number.

Shared and exclusive queue locks have the bounds below, at zero load, with
the same conventions. The uncontended acquire and the handoff above are the
first two rows for exclusive-only use, and their limits are unchanged. Every
row ends at the edge at which wake_o rises for a WAIT read held on the
window that is granted, except the first, which ends as the uncontended
acquire does. Each row holds for the setup that it states, with no tile reset
and no NACK, and the setups use the times and terms given under queue order.
For a group that the home granted, hL is 0.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - path
     - measured at the ports
     - limit
   * - uncontended acquire in either mode, and a reader joining the group that holds the lock with no writer queued
     - From the edge at which the LOCK_ACQ W beat is accepted to the edge at which RVALID first rises for a WAIT read of that window issued right after, h from tile to home, with wait_ack_i low throughout. A joining reader's ACQ reaches the home after the group's first ACTIVE, for which a LOCK_ACQ W beat accepted at least 2hL cycles after the group's first grant is enough, and no exclusive LOCK_ACQ of the lock is pending at any time from that beat to the reader's grant.
     - 4h + 12 cycles
   * - writer to writer, and writer to the first reader of the next group
     - From the edge at which the holder's LOCK_REL W beat is accepted to the next holder's wake, h from holder to next holder. The next holder launches after the holder's grant, no other LOCK_ACQ of the lock is pending from the holder's grant to the next holder's wake, and the holder's LOCK_REL W beat is accepted at least 2(hN + hH) + 12 cycles after the next holder's LOCK_ACQ W beat, hN and hH from the next holder and the holder to the home. The writer's ACTIVE to the home is not on this path.
     - 2h + 10 cycles
   * - reader to the next reader of its group
     - From the edge at which wake_o of a granted reader rises to the wake of the next reader of its group, h' hops apart. The next reader's ACQ reaches the home right after the granted reader's, as fixed under queue order, and its LOCK_ACQ W beat is accepted at least 2(hN + hG) + 14 cycles before the granted reader's wake, hN and hG from the next and the granted reader to the home. Both readers then wait behind a writer.
     - 2h' + 10 cycles
   * - last reader of a group to the writer behind it
     - From the edge at which the last reader's LOCK_REL W beat is accepted to the writer's wake, h1 from reader to home and h2 from home to writer. The writer's ACQ reaches the home after the ACQ of every reader of the group and before the last reader's REL, which arrives after the REL of every other reader, all as fixed under queue order. Both the writer's ACQ and the last reader's REL reach the home after the group's first ACTIVE, for which W beats accepted at least 2hL cycles after the group's first grant are enough.
     - 2(h1 + h2) + 12 cycles
   * - writer ahead of a group to the writer behind it, group size returned by COUNT
     - From the edge at which the LOCK_REL W beat of the writer ahead of the group is accepted to the wake of the writer behind it, hL from the writer ahead to home and h2 from home to the writer behind. The group's first reader queues right behind the writer ahead, with its LOCK_ACQ W beat accepted at least 2(hR + hL) + 12 cycles before that LOCK_REL W beat, hR from that reader to the home. The ACQ of the writer behind is the first to reach the home after those of the group, and its LOCK_ACQ W beat is accepted no later than 2(hL - h2) cycles after that LOCK_REL W beat. Every reader of the group has its LOCK_REL W beat accepted no later than 6hL - 2hk + 9 cycles after that LOCK_REL W beat, hk from that reader to the home.
     - 6hL + 2h2 + 22 cycles

The fourth row is the one handoff through the home. The last row covers a
writer behind whose ACQ reaches the home before the ACTIVE of the writer
ahead of the group, so that the group's size comes back by COUNT. Its setup
also covers an ACQ that arrives before the writer ahead releases, in which
case the COUNT waits at the writer ahead and the group's size comes back
sooner.
