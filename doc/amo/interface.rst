Atomic and reduction unit interface specification
=================================================

The atomic and reduction unit (``bzm_amo_top``) sits in front of the slice on its
request and response ports. Upstream it offers the slice's request and response
protocol with two more operations, ATOMIC, which returns the old values, and
REDUCE, which returns an acknowledgement only. Downstream it is a master of the
same protocol, so it works in front of the slice or in front of any cache that
speaks that protocol and the sector drop. Atomics are performed either locally,
in a buffer of 32 chunks of 64 bytes that the unit fetches through the slice, or
far, as AXI atomic transactions on its own 256-bit AXI4 master. Software sets the
unit's region table, enable and age limit and reads its counters through APB.

The unit runs on the slice's clock (``i_clk``, 400 MHz) with one synchronous
active-low reset (``i_rst_n``). Every request that is not an atomic passes
through in order, with at most two cycles added on the way in and one on the way
out, unless it meets an atomic in progress or a RELEASE that waits at the head of
the request stage (see Release part), or the unit's own writes, fetches and drops
take the slice port first (up to a cycle for each). A RELEASE at DIE scope waits there only
while its requester has a request in the hold queue, a far atomic queued or
outstanding, or three releases outstanding. A RELEASE wider than DIE also takes
step 3 of the release part there first (the unit's own writes and its own
RELEASE). The requests behind a waiting RELEASE wait with it.

Ports
-----

Upstream request port
~~~~~~~~~~~~~~~~~~~~~

A request is transferred in a cycle where ``i_req_valid`` and ``o_req_ready`` are
both high, and the requester holds it stable while it waits. The port ends in a
staging register of two places, and ``o_req_ready`` is a flop output that depends
on nothing offered in the same cycle. It is high in cycle c when the stage held
at most one request at the end of cycle c-1. A request leaves the stage at the
earliest in the cycle after its acceptance, and requests leave in acceptance
order.

=====================  =====  ======================================================
signal                 width  meaning
=====================  =====  ======================================================
``i_req_valid``        1      a request is offered
``o_req_ready``        1      the unit takes it in this cycle
``i_req_op``           3      see Operations
``i_req_scope``        2      0 DIE, 1 DEVICE, 2 SYSTEM; 3 is reserved
``i_req_addr``         48     byte address of a 64-byte chunk; bits 5:0 are ignored
``i_req_mask``         64     byte mask over the chunk
``i_req_data``         512    write data, or the operand of each lane (the swap value
                              for EXCH and CAS); byte i in bits 8i+7:8i
``i_req_cmp``          512    compare value of each lane for CAS, ignored otherwise
``i_req_amo_op``       4      atomic operation, ATOMIC and REDUCE only
``i_req_amo_type``     3      atomic type, ATOMIC and REDUCE only
``i_req_sem``          2      0 RELAXED, 1 ACQUIRE, 2 RELEASE, 3 ACQ_REL; ATOMIC and
                              REDUCE only
``i_req_id``           6      requester id; the group is ``id[5:2]``
``i_req_tag``          8      transaction tag, returned with the response
=====================  =====  ======================================================

Upstream response port
~~~~~~~~~~~~~~~~~~~~~~

=====================  =====  ======================================================
signal                 width  meaning
=====================  =====  ======================================================
``o_rsp_valid``        1      a response is offered; held with its payload until ready
``i_rsp_ready``        1      the requester takes it
``o_rsp_op``           2      0 READ_DATA, 1 WRITE_ACK, 2 ACQUIRE_ACK, 3 RELEASE_ACK
``o_rsp_id``           6      requester id of the request
``o_rsp_tag``          8      tag of the request
``o_rsp_data``         512    read data, or the old values of an ATOMIC; zero for
                              other responses
``o_rsp_error``        1      the request failed (see Errors)
=====================  =====  ======================================================

Every request receives exactly one response, at most one per cycle, in any order.
The requester matches them by id and tag and must accept responses without
waiting for its own requests to be accepted. Data of a passed request is what the
slice returned, except that every error response carries zero data, that of a
passed READ included.

Downstream slice port
~~~~~~~~~~~~~~~~~~~~~

The downstream ports are the slice's request and response ports seen from the
other side, with the slice's widths and meanings and op 4 DROP. The unit holds a
request stable while ``i_dn_req_ready`` is low and drives ``o_dn_rsp_ready``
from a flop.

=====================  =====  ======================================================
signal                 width  meaning
=====================  =====  ======================================================
``o_dn_req_valid``     1      a request is offered to the slice
``i_dn_req_ready``     1      the slice takes it
``o_dn_req_op``        3      0 READ, 1 WRITE, 2 ACQUIRE, 3 RELEASE, 4 DROP
``o_dn_req_scope``     2      scope
``o_dn_req_addr``      48     chunk address, bits 5:0 zero
``o_dn_req_mask``      64     byte mask
``o_dn_req_data``      512    write data
``o_dn_req_id``        6      requester id, or AMO_OWN_ID for the unit's own requests
``o_dn_req_tag``       8      tag chosen by the unit (see Downstream tags)
``i_dn_rsp_valid``     1      a response is offered by the slice
``o_dn_rsp_ready``     1      the unit takes it
``i_dn_rsp_op``        2      response op
``i_dn_rsp_id``        6      id
``i_dn_rsp_tag``       8      tag
``i_dn_rsp_data``      512    read data
``i_dn_rsp_error``     1      error
=====================  =====  ======================================================

AXI4 master
~~~~~~~~~~~

The unit's AXI4 master has the AW, W, B and R channels with the AXI4 names and
``o_``/``i_`` prefixes. It issues no reads, so it has no AR channel and holds
``o_rready`` high except in reset.

=================================  =====  ==========================================
signal                             width  meaning
=================================  =====  ==========================================
``o_awvalid``, ``i_awready``       1      write address handshake
``o_awid``                         5      far slot of the chunk (see Far atomics)
``o_awaddr``                       48     byte address of the lane
``o_awlen``                        8      always 0, one beat
``o_awsize``                       3      see AXI encodings
``o_awburst``                      2      0b01, INCR
``o_awcache``                      4      0b0010
``o_awprot``                       3      0b010
``o_awatop``                       6      atomic operation, as AXI5 AWATOP
``o_awuser``                       5      [1:0] scope, [3:2] user operation, [4]
                                          signed compare for INC and DEC
``o_wvalid``, ``i_wready``         1      write data handshake
``o_wdata``                        256    operand bytes at their byte lanes
``o_wstrb``                        32     operand bytes
``o_wlast``                        1      always 1
``i_bvalid``, ``o_bready``         1      write response handshake
``i_bid``                          5      id
``i_bresp``                        2      response
``i_rvalid``, ``o_rready``         1      read data handshake (old values)
``i_rid``                          5      id
``i_rdata``                        256    old value at the lane's byte lanes
``i_rresp``                        2      response
``i_rlast``                        1      last beat, always 1 for an atomic
=================================  =====  ==========================================

APB and interrupt
~~~~~~~~~~~~~~~~~

``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[11:0]``, ``i_pwdata[31:0]``,
``o_prdata[31:0]``, ``o_pready``, ``o_pslverr`` follow APB with a setup and an
access phase, as at the slice. ``o_pready`` is high from cycle 1 after reset on,
so every access takes two cycles. ``o_pslverr`` is high only in the access phase
of a failing access. ``o_irq`` is high while any bit of ERR_STATUS is set whose
IRQ_ENABLE bit is set.

Parameter
~~~~~~~~~

``AMO_OWN_ID`` (default 63) is the requester id of the unit's own requests to
the slice. Upstream requests with this id are refused (see Errors).

Port timing
-----------

Every port is synchronous to the rising edge of ``i_clk``, and the times below
count from that edge at the unit's clock port. The neighbours (the requesters,
the slice, APB and the AXI interconnect) are expected on the same clock tree as
the unit, and each side of a port has 40% of the period.

==========  ========================================  =========================================
ports       latest change (setup)                     earliest change (hold)
==========  ========================================  =========================================
inputs      1000 ps after the edge, for the           230 ps after the edge, at both corners
            neighbour's launch, logic and wire
outputs     1500 ps after the edge, so 1000 ps        at the edge or later, at both corners
            remain for the neighbour's wire, logic
            and setup
==========  ========================================  =========================================

An input, ``i_rst_n`` included, must not change before 230 ps after the edge
(the minimum input delay of the constraints). This is the earliest launch of a
neighbour that drives it from a flop with a clock insertion of at least 200 ps
and a clock-to-output delay of at least 30 ps, the figures of the slice's layout
at the fast corner. The outputs are constrained only not to change before
the edge (a minimum output delay of 0). Their real earliest change is the
unit's own clock insertion plus a flop's clock-to-output delay, which only a
layout gives, and a neighbour that captures an output needs its clock insertion
plus its hold time below it. The unit has not been laid out, so these figures
are the budgets of its constraints and hold at its ports is not signed off.

Operations
----------

=====  =========  ===================================================  ============
code   op         handling                                             response
=====  =========  ===================================================  ============
0      READ       passed to the slice                                  READ_DATA
1      WRITE      passed to the slice                                  WRITE_ACK
2      ACQUIRE    passed to the slice, with the acquire rules below    ACQUIRE_ACK
3      RELEASE    passed to the slice, after the release part below    RELEASE_ACK
4      DROP       passed to the slice                                  WRITE_ACK
5      ATOMIC     performed locally or far, returns the old values     READ_DATA
6      REDUCE     performed locally or far, no data                    WRITE_ACK
7      unknown    answered with error, no effect                       READ_DATA
=====  =========  ===================================================  ============

A passed request reaches the slice with its op, scope, address, mask, data and
id unchanged and is answered with the slice's response. Passed requests are
never served by the unit, and plain requests with a reserved scope or an empty
mask are passed and answered by the slice.

Atomic operations and types
~~~~~~~~~~~~~~~~~~~~~~~~~~~

======  =====  ==============================================================
code    op     new value of a lane (old is the value before, x the operand)
======  =====  ==============================================================
0       ADD    old + x, wrapping; IEEE-754 add for F32
1       MIN    the smaller of old and x in the type's ordering
2       MAX    the larger of old and x in the type's ordering
3       AND    old & x
4       OR     old | x
5       XOR    old ^ x
6       INC    (old >= x) ? 0 : old + 1
7       DEC    (old == 0 || old > x) ? x : old - 1
8       EXCH   x
9       CAS    (old == c) ? x : old, with c the lane of ``i_req_cmp``
10-15          malformed
======  =====  ==============================================================

======  =====  =======================================  ======================
code    type   ordering                                 lane
======  =====  =======================================  ======================
0       U32    unsigned                                 4 bytes
1       S32    two's complement                         4 bytes
2       U64    unsigned                                 8 bytes
3       S64    two's complement                         8 bytes
4       F32    IEEE-754 binary32, ADD only              4 bytes
5-7            malformed
======  =====  =======================================  ======================

The comparisons of MIN, MAX, INC and DEC use the type's ordering, and CAS
compares bits. REDUCE takes every operation except EXCH and CAS.

F32 ADD is the binary32 sum rounded to nearest even, with these rules:

* a subnormal input is taken as a zero of its sign, and a subnormal result is
  flushed to a zero of its sign;
* every NaN result, also inf + -inf and any NaN input, is 0x7FC00000;
* an exact zero sum is +0, except (-0) + (-0), which is -0;
* an overflow rounds to infinity of the sum's sign.

Lanes
~~~~~

The byte mask selects whole, naturally aligned lanes of the type: lane i of a
32-bit type holds bytes 4i to 4i+3 (16 lanes), lane i of a 64-bit type bytes 8i
to 8i+7 (8 lanes). Values are little-endian. The operation is applied to each
selected lane on its own, and the lanes of one request are performed together,
as one indivisible step when local. An ATOMIC returns READ_DATA whose data holds
the old value of each selected lane and zero in every other byte.

Placement
---------

The region policy of an atomic is taken from the unit's region table in the
acceptance cycle, as at the slice (lowest-numbered enabled region, else
CTRL.DEFAULT_POLICY). Software programs the unit's table to match the slice's.
The policy and the scope place the atomic:

==================  ======  ================
region policy       DIE     DEVICE, SYSTEM
==================  ======  ================
write-back          local   local
write-through       local   far
streaming           local   far
uncached            far     far
==================  ======  ================

Write-back regions are die-private, so the slice is their coherence point at
every scope and their atomics stay local.

Local atomics
~~~~~~~~~~~~~

A local atomic is performed on the chunk's buffer entry. The buffer is the
coherence point of a chunk while it holds it. We handle the chunk in these
steps:

1. Fetch. A miss allocates an entry and fetches the chunk by a READ at DIE scope
   with a full mask under ``AMO_OWN_ID``. An entry is allocated from the free
   entries, else from the clean entries with no operation in flight and no
   write unanswered, oldest allocation first. When none exists the atomic waits
   in the hold queue, and the oldest dirty entry without operations in flight
   is written to make room.
2. Operate. Atomics on a valid entry are performed in the order they leave the
   hold stage, one per cycle, and set the dirty bit of every byte of a selected
   lane (also when the value does not change).
3. Write. The dirty bytes are sent to the slice by a WRITE with their byte mask,
   at DIE scope, under ``AMO_OWN_ID``:

   * when the entry is chosen to make room,
   * when a plain request to the line must see them (see Ordering),
   * before the first far atomic of the chunk, which then frees the entry,
   * on a release part or plain release wider than DIE, for every dirty entry
     whose region policy is not write-back,
   * when the entry has been dirty for AGE_LIMIT cycles,
   * on a region table change that can move an address out of write-back
     (see Leaving write-back).

   A write copies the dirty bytes and clears their dirty bits when it is issued.
   Atomics go on working on the entry while it is in flight and set the bits
   again, so atomics never wait for the unit's own writes. An entry has at most
   three writes in flight, and is never freed while one is unanswered.

Every request of the unit carries ``AMO_OWN_ID``, so the slice keeps them in
order among themselves.

Far atomics
~~~~~~~~~~~

A far atomic becomes one AXI atomic transaction per selected lane. Before the
first far atomic of a chunk, the unit allocates a far slot for the chunk, which
holds every plain request and local atomic of the chunk's line, and then:

1. if the chunk has a buffer entry, writes its dirty bytes, waits for the answer
   of every write of the entry and frees it;
2. sends a DROP at DIE scope with the mask of the whole chunk under
   ``AMO_OWN_ID`` and waits for its answer, which the slice gives only once every
   earlier write of the line, the unit's own included, has its B from memory;
3. issues the lanes.

Later far atomics of a chunk whose slot is active issue at once, without a drop.
The slot is freed when no far atomic of the chunk is waiting or outstanding, and
the line is then released. There are 32 slots, and at most 32 AXI atomics are
outstanding. A far atomic is complete when every one of its lanes has its B, and
its R where it has one. An ATOMIC is answered with READ_DATA carrying the old
value of every lane, a REDUCE with WRITE_ACK.

AXI encodings
~~~~~~~~~~~~~

Every transaction is one beat (``AWLEN`` 0, ``WLAST`` 1), INCR, ``AWID`` the far
slot of the chunk, ``AWADDR`` the address of the lane's first byte, and
``AWUSER[1:0]`` the atomic's scope. The lane's bytes sit at their byte lanes of
the 256-bit bus (address modulo 32), and ``WSTRB`` marks them. Lanes of one
request are issued in ascending lane order. Transactions with one ``AWID`` must
be performed by memory in the order of their AW, which is the order of the
atomics of the chunk, and their B and R responses come in that order, as AXI
requires for one ID.

==========  ===========  ========================  =========  =========  ==========
operation   type         AWATOP                    AWUSER     AWSIZE     W data
                                                   [4:2]
==========  ===========  ========================  =========  =========  ==========
ADD         integer      base + 0b000 (ADD)        000        lane       x
ADD         F32          base + 0b000              011        2          x
MIN         U32, U64     base + 0b111 (UMIN)       000        lane       x
MIN         S32, S64     base + 0b101 (SMIN)       000        lane       x
MAX         U32, U64     base + 0b110 (UMAX)       000        lane       x
MAX         S32, S64     base + 0b100 (SMAX)       000        lane       x
AND         any          base + 0b001 (CLR)        000        lane       ~x
OR          any          base + 0b011 (SET)        000        lane       x
XOR         any          base + 0b010 (EOR)        000        lane       x
INC         U32, U64     base + 0b000              001        lane       x
INC         S32, S64     base + 0b000              101        lane       x
DEC         U32, U64     base + 0b000              010        lane       x
DEC         S32, S64     base + 0b000              110        lane       x
EXCH        any          0b110000 (AtomicSwap)     000        lane       x
CAS         any          0b110001 (AtomicCompare)  000        2 x lane   c and x
==========  ===========  ========================  =========  =========  ==========

The base is 0b100000 (AtomicLoad) for ATOMIC and 0b010000 (AtomicStore) for
REDUCE; EXCH and CAS are ATOMIC only. AWSIZE "lane" is 2 for 32-bit types and 3
for 64-bit types. The AWUSER operation (bits 3:2: 1 INC, 2 DEC, 3 F32 ADD, with
bit 4 set for a signed compare) replaces the ADD of AWATOP, and memory applies
the operation of the operations table to the lane of AWSIZE bytes, F32 ADD with
the rules given there.

AtomicCompare sends twice the lane size, aligned to that size. The compare value
c sits at the lane's own bytes (``AWADDR``) and the swap value x in the other
half of the aligned window, so for a lane in the upper half the swap value comes
first. AtomicLoad, AtomicSwap and AtomicCompare return the old value in one R
beat (``RLAST`` 1, ``RID`` the AWID) at the lane's byte lanes, and every
transaction returns one B. R and B of one transaction can come in either order.
RRESP or BRESP of SLVERR or DECERR is an error, and EXOKAY is taken as OKAY.

Downstream tags
---------------

The unit sends its own requests under ``AMO_OWN_ID`` with the tags below.
Every other request it sends carries a requester id and a tag from a pool of 256
that the unit restores on the answer, so the tags seen by the slice are unique
among its outstanding requests of any id.

============  ======================  ===========================================
tag[7:5]      request                 tag[4:0]
============  ======================  ===========================================
0             fetch (READ)            buffer entry
1             write (WRITE)           buffer entry
2             drop (DROP)             far slot
3             own release (RELEASE)   0
4             second write (WRITE)    buffer entry
5             third write (WRITE)     buffer entry
============  ======================  ===========================================

A write takes the lowest of codes 1, 4 and 5 that no unanswered write of its
entry holds, so the unit's outstanding requests never share an id and a tag.

Semantics
---------

Release part
~~~~~~~~~~~~

An atomic with RELEASE or ACQ_REL semantics at scope S from requester r runs a
release part before it is performed. The request stays at the head of the
request stage, so no later request leaves the stage meanwhile:

1. it waits until no earlier request of r is in the hold queue and no far atomic
   of r is outstanding;
2. it waits until r has fewer than three releases outstanding at the slice, and
   sends a RELEASE at S with id r, whose answer the unit consumes;
3. for S wider than DIE, it writes every buffer entry that is dirty or has
   operations in flight and whose policy is not write-back (an entry counts as
   not write-back once CTRL or a REGION_CTRL has been written since it was
   allocated), once those operations are done. It waits for the answers of these writes and
   until ``AMO_OWN_ID`` has fewer than three releases outstanding, and sends a
   RELEASE at S under ``AMO_OWN_ID``, whose answer the unit consumes.

When either release is answered with error, the atomic is answered with error and
has no effect. Otherwise it is performed as placed.

A plain RELEASE from r at S takes steps 1 and 3 (step 3 for S wider than DIE),
waits until r has fewer than three releases outstanding, and is then passed.
When the own release of step 3 failed, the slice's answer to the passed RELEASE
is sent upstream with error. A WRITE_ACK of a write-through write only says the
write is in the slice's write buffer, so the own release is what waits for
memory.

Acquire part
~~~~~~~~~~~~

An atomic with ACQUIRE or ACQ_REL semantics at S from r runs an acquire part
after it is performed: the unit sends an ACQUIRE at S with id r, and the
atomic's response waits for its answer. For S wider than DIE, every clean buffer
entry whose policy is not write-back (as counted above) and that has no
operation in flight is freed in the cycle after the ACQUIRE is sent. A plain
ACQUIRE at S wider than DIE frees the same entries when it is passed. When the
ACQUIRE is answered with error, the atomic's response carries error and zero
data, and the atomic has had its effect.

Release limit
~~~~~~~~~~~~~

The slice lets a requester have three releases outstanding. The unit counts the
releases outstanding at the slice per id, its own included, and never sends a
fourth, so the slice's port stage never stalls on one.

Ordering
--------

Holding
~~~~~~~

A request that meets an atomic in progress waits in the hold queue of 16
requests. A request to line L is held when:

* another request to L is in the hold queue (per-line order is acceptance
  order), or
* it is not a far atomic and a far slot holds a chunk of L, or
* it is a plain READ, WRITE or DROP and a buffer entry of a chunk of L is
  fetching, holds dirty bytes, has operations in flight or has a write not yet
  answered, or
* it is a plain READ, WRITE or DROP and a fetch, write or drop of the unit waits
  for the passed requests of L's bucket (see Relying on the slice), or
* it is a local atomic whose chunk is fetching, or which misses while no entry
  can be allocated, or
* it is a far atomic whose chunk's entry is fetching or has operations in
  flight.

A plain request held for dirty bytes makes the unit write them. A held request
leaves the queue, oldest first among those of its line, once its reason is gone,
and ahead of new requests. Requests to other lines pass. When the hold queue is
full, a request that must be held waits at the head of the request stage, and the
requests behind it wait with it. Fences (ACQUIRE, RELEASE) have no line and are
never held.

A plain WRITE or DROP that passes to a chunk with a clean buffer entry frees the
entry in the cycle it passes, so that later atomics fetch the chunk again after
it. A plain READ leaves the entry valid.

Relying on the slice
~~~~~~~~~~~~~~~~~~~~

The unit relies only on the slice's ordering rules (Bazaruto-MSHR interface
specification, section "Where requests meet"). Requests of different groups are
ordered only once one of them is answered, so the unit orders them by waiting
for answers in both directions.

* A plain request that must follow a write or drop of the unit is held until its
  answer (above).
* A fetch, write or drop of the unit waits until every plain READ, WRITE or DROP
  that the unit passed to its line earlier has been answered. The unit counts
  passed, unanswered requests per bucket of lines (the low six bits of the line
  address XOR the next six), so a request of another line of the bucket can
  delay it but never lets it pass early. While it waits, plain requests of that
  bucket are held, so the wait ends.

Where requests meet
~~~~~~~~~~~~~~~~~~~

* Two atomics to one chunk are performed in the order they leave the hold stage,
  which for one line is acceptance order. Atomics to different chunks, or an
  atomic and a far atomic of another line, are performed in either order.
* A local and a far atomic of one chunk: the far atomic waits for the local ones
  before it in the hold stage and for the write of their result, and a later
  local atomic waits until the chunk's far slot is freed, then fetches the chunk
  again.
* A plain request and an atomic of one line from one group are ordered in
  acceptance order. From different groups, the order is free while both are
  waiting, and an atomic answered before a request is accepted is seen by it.
* A plain WRITE acknowledged before an atomic is accepted is seen by the atomic.
* A plain READ accepted after an atomic of its line was answered sees the atomic.
  A plain READ of DIE scope from the same requester after its far atomic was
  answered sees the far atomic's value in memory or a later one.
* A far atomic is never issued before the slice has answered the chunk's drop, so
  no die copy can be older than memory or overtake it.
* Requests from other agents to memory meet far atomics only at memory, which
  applies each in one step.

Leaving write-back
~~~~~~~~~~~~~~~~~~

The unit's dirty bytes of a write-back region are only in the unit. A write that
can move an address out of write-back (the same register writes that start the
slice's clean walk) makes the unit write every dirty entry and sets
CTRL.FLUSH_BUSY from the cycle after its access phase until every write so
started is answered. Software changes the unit's region table first, waits for
FLUSH_BUSY to read 0, and then changes the slice's table, whose clean walk takes
the bytes to memory.

Errors
------

===========================================  ==============================================
event                                        outcome
===========================================  ==============================================
op 7                                         READ_DATA with error; no effect;
                                             ERR_STATUS.REFUSED, CNT_REFUSED
upstream request with id ``AMO_OWN_ID``      the op's own response with error; no effect;
                                             ERR_STATUS.REFUSED, CNT_REFUSED
malformed ATOMIC or REDUCE: operation 10     the op's own response with error; no effect;
to 15, type 5 to 7, F32 with an operation    ERR_STATUS.REFUSED, CNT_REFUSED
other than ADD, REDUCE with EXCH or CAS,
reserved scope, empty mask, a lane with
some but not all bytes selected
ATOMIC or REDUCE while CTRL.ENABLE is 0      the op's own response with error; no effect;
                                             ERR_STATUS.REFUSED, CNT_REFUSED
fetch answered with error                    every local atomic waiting on the chunk,
                                             those queued behind the atomic whose fetch
                                             failed included, is answered with error and
                                             has no effect, and the entry is freed; a far
                                             atomic held behind the fetch then goes to
                                             memory as usual; ERR_STATUS.FETCH_ERR,
                                             CNT_FETCH_ERR (one per fetch)
SLVERR or DECERR on a lane of a far atomic   the request is answered with error and zero
                                             data (REDUCE included), no retry; other lanes
                                             keep their effect; ERR_STATUS.FAR_ERR,
                                             CNT_FAR_ERR
drop answered with error                     every far atomic waiting for the drop is
                                             answered with error and has no effect; the
                                             slot is freed; ERR_STATUS.DROP_ERR
own release answered with error (a write     ERR_STATUS.REL_ERR, CNT_REL_ERR, and the
of the unit failed at memory)                atomic or plain release that waited on it is
                                             answered with error
===========================================  ==============================================

The op's own response is READ_DATA for READ and ATOMIC, WRITE_ACK for WRITE,
DROP and REDUCE, ACQUIRE_ACK for ACQUIRE and RELEASE_ACK for RELEASE.

A local atomic of the chunk that leaves the request stage after the atomic whose
fetch failed, and before the slice answers that fetch, fails with it. One
accepted after the first of these error responses is offered upstream fetches
the chunk again. For a local atomic between the two, either outcome is allowed.

Reset
-----

There is one clock domain, so a reset resets the whole unit, and the slice and
the AXI interconnect are reset with it. Buffer contents, held requests and
transactions in flight are dropped, registers take their reset values, and
counters and error status are cleared.

No port takes a transfer while ``i_rst_n`` is low: ``o_req_ready``,
``o_dn_rsp_ready``, ``o_pready``, ``o_rready`` and ``o_bready`` are low, and so
is every output valid. Cycle 0 is the first cycle with ``i_rst_n`` high.

=============================  =============================================
port                           first cycle it takes a transfer
=============================  =============================================
request (``o_req_ready``)      cycle 1
APB (``o_pready``)             cycle 1, the access phase of a setup in cycle 0
slice response, AXI R and B    cycle 1
=============================  =============================================

An APB access whose setup phase falls in reset completes in cycle 1 without
PSLVERR and has no effect, and a read returns zero.

Registers
---------

APB, 32-bit registers at byte offsets. An access to an unmapped offset, or a
write to a read-only register, sets PSLVERR; such a read returns zero and such a
write has no effect. Bits outside the listed fields read as 0, and writes to them
are ignored.

=================  ======================  ======  =============================================
offset             name                    access  fields (reset value)
=================  ======================  ======  =============================================
0x000              ID                      RO      0x425A4D41
0x004              CTRL                    RW      [0] ENABLE (reset 1), [5:4] DEFAULT_POLICY
                                                   (0 WB, 1 WT, 2 STREAM, 3 UC; reset 0), [8]
                                                   FLUSH_BUSY (read-only; reset 0)
0x008              AGE_LIMIT               RW      [15:0] cycles an entry stays dirty before it
                                                   is written; 0 disables (reset 512)
0x00C              ERR_STATUS              RW1C    [0] REFUSED, [1] FETCH_ERR, [2] FAR_ERR,
                                                   [3] REL_ERR, [4] DROP_ERR; sticky (reset 0)
0x010              IRQ_ENABLE              RW      bits as ERR_STATUS (reset 0)
0x018              CNT_CTRL                WO      write 1 to [0] clears every counter; reads 0
0x020              CNT_LOCAL               RO      local atomics performed
0x024              CNT_FAR                 RO      AXI atomics issued (one per lane of a far
                                                   atomic); the event is the first cycle in
                                                   which ``o_awvalid`` is high with the
                                                   atomic's address
0x028              CNT_REDUCE              RO      REDUCE requests accepted and not refused
0x02C              CNT_BUF_HIT             RO      local atomics that found their chunk valid
                                                   when they first left the request stage
0x030              CNT_BUF_MISS            RO      local atomics that allocated an entry
0x034              CNT_HOLD                RO      cycles with the hold queue not empty
0x038              CNT_FAR_PENDING         RO      AXI atomics outstanding, summed per cycle;
                                                   an atomic counts in each cycle after its AW
                                                   handshake up to and including the cycle of
                                                   its last response (B, and R where it has
                                                   one), so CNT_FAR_PENDING divided by CNT_FAR
                                                   is the mean far latency in cycles
0x03C              CNT_FAR_ERR             RO      AXI atomics with SLVERR or DECERR; the
                                                   event is the handshake of the atomic's first
                                                   B or R that carries either, so an atomic
                                                   with both on its B and its R counts once
0x040              CNT_REL_ERR             RO      own releases answered with error
0x044              CNT_FETCH_ERR           RO      fetches answered with error
0x048              CNT_REFUSED             RO      requests refused at decode
0x100 + 0x20r      REGION_BASE_LO(r)       RW      [31:12] as at the slice (staged, reset 0)
0x104 + 0x20r      REGION_BASE_HI(r)       RW      [15:0] as at the slice (staged, reset 0)
0x108 + 0x20r      REGION_LIMIT_LO(r)      RW      [31:12] as at the slice (staged, reset 0)
0x10C + 0x20r      REGION_LIMIT_HI(r)      RW      [15:0] as at the slice (staged, reset 0)
0x110 + 0x20r      REGION_CTRL(r)          RW      [0] ENABLE, [5:4] POLICY; a write commits
                                                   the staged base and limit (reset 0)
=================  ======================  ======  =============================================

The region registers have the slice's fields, reset values and timing: a
REGION_CTRL write takes effect for requests accepted from the cycle after its
access phase.

Counters are 32 bits and wrap. A counter adds an event at the end of the cycle
after it, so a read returns the events up to the second cycle before its setup
phase. A CNT_CTRL clear drops every event before its access phase and keeps the
events from that cycle on. For example, the error B of an AtomicStore in cycle t
is returned by a read set up in t+2 or later and dropped by a clear whose access
phase is in t+1 or later.

The register header ``include/bzm_amo_regs.h`` gives these offsets and fields to
software and to the testbench.

Targets
-------

=================================================  ===============================================
figure                                             target
=================================================  ===============================================
pass-through, all-hit traffic of the slice's use   at least 0.95 requests accepted per cycle; at
case 5 through the unit                            most 2 cycles added to a request, 1 to a
                                                   response
hot reductions: 64 requesters, 32-bit ADD at DIE   at least 0.95 requests accepted per cycle over
scope on 8 words of a write-back region            100,000 cycles; every final value exact
hot atomics with return on one 32-bit word         at least 0.95 per cycle; the old values form
                                                   one order of the operations
F32 ADD with return on one word / on 16 chunks     at least 0.45 / 0.95 per cycle
far atomics, DEVICE scope, write-through region,   32 outstanding sustained; final values exact
40 to 400 cycles of memory latency                 with a remote agent adding to the same words
local atomic on a buffered chunk                   response at most 6 cycles after acceptance
=================================================  ===============================================

A request added 2 cycles reaches the slice port in the second cycle after its
acceptance. The port takes one request per cycle, and the unit's own writes,
fetches and drops take it ahead of passed requests, so that steady pass-through
traffic cannot starve them. Each own request that the port takes while passed
requests wait delays those behind it by up to a cycle, until passed requests
stop waiting. A response added 1 cycle is offered upstream in the cycle after
the slice offered it, when no other response of the unit waits and the slice did
not answer one of the unit's own fetches in the cycle before. A slice answer
that follows the answer to an own fetch in the next cycle goes upstream a cycle
later (s+2). A plain RELEASE
at DIE scope reaches the slice port in the second cycle after its acceptance
like every passed request, when its requester has no request in the hold queue,
no far atomic queued or outstanding and fewer than three releases outstanding.
Each figure is measured by its ``make amo-target-*`` target of the testbench.
