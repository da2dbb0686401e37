Bazaruto-MSHR interface specification
=====================================

Bazaruto-MSHR is the miss-handling side of one GPU L2 slice: 512 KiB, 16 ways,
256 sets of 128-byte lines in four 32-byte sectors. Requesters send 64-byte
requests on one valid/ready port and receive one response per request on another.
Misses are tracked in 128 MSHR entries that share 512 merge targets, and memory
is reached through a 256-bit AXI4 master. Software sets region policies, the
merge mode and reads counters through APB. Everything runs on one clock
(``i_clk``, 400 MHz) with one synchronous active-low reset (``i_rst_n``).

This document gives everything that can be seen at the ports and registers. The
unit structure behind it is in the microarchitecture notes.

Ports
-----

Request port
~~~~~~~~~~~~

A request is transferred in a cycle where ``i_req_valid`` and ``o_req_ready`` are
both high. The requester must hold a request stable while it waits for ready.

The port ends in a staging register of two places, and ``o_req_ready`` is the
output of a flop. It never depends on the request offered, on the response port or
on APB in the same cycle. The ready rule is exact:

* ``o_req_ready`` is high in cycle c when the tag clear walk had ended by cycle c-1
  and the stage held at most one request at the end of cycle c-1, that is after
  the acceptance and the departure of that cycle. It is low otherwise.
* A request leaves the stage when S0 takes it, at the earliest in the cycle after
  its acceptance.

While S0 takes one request per cycle the stage holds at most one, so ready stays
high and one request per cycle is accepted. When S0 takes none, ready is low from
the cycle after the second place fills until the cycle after a request leaves.

Requests leave the stage in acceptance order, except that an ACQUIRE leaves ahead
of an earlier request in the stage that is not an ACQUIRE, and an ACQUIRE whose
wait would be empty leaves ahead of an earlier ACQUIRE whose wait would not (see
Replay service). The policy of a request
(see Policies), the merge mode of an acquire (see Merge modes) and the clean walk's
count of writes are taken in its acceptance cycle, whatever time the request then
spends in the stage.

=================  =====  ===========================================================
signal             width  meaning
=================  =====  ===========================================================
``i_req_valid``    1      a request is offered
``o_req_ready``    1      the slice takes it in this cycle
``i_req_op``       3      0 READ, 1 WRITE, 2 ACQUIRE, 3 RELEASE, 4 DROP; 5 to 7 are
                          unknown ops
``i_req_scope``    2      0 DIE, 1 DEVICE, 2 SYSTEM; 3 is reserved
``i_req_addr``     48     byte address of a 64-byte chunk; bits 5:0 are ignored, bit 6
                          selects the half of the line
``i_req_mask``     64     byte mask over the chunk (reads, writes and drops)
``i_req_data``     512    write data, byte i in bits 8i+7:8i
``i_req_id``       6      requester id; the group is ``id[5:2]``
``i_req_tag``      8      transaction tag, returned with the response
=================  =====  ===========================================================

Acquires and releases ignore the address, mask and data. Drops ignore the data.

Response port
~~~~~~~~~~~~~

=================  =====  ===========================================================
signal             width  meaning
=================  =====  ===========================================================
``o_rsp_valid``    1      a response is offered; held with its payload until ready
``i_rsp_ready``    1      the requester takes it
``o_rsp_op``       2      0 READ_DATA, 1 WRITE_ACK, 2 ACQUIRE_ACK, 3 RELEASE_ACK
``o_rsp_id``       6      requester id of the request
``o_rsp_tag``      8      tag of the request
``o_rsp_data``     512    read data of the chunk; zero for other responses and
                          for every error response
``o_rsp_error``    1      the request failed (see Errors)
=================  =====  ===========================================================

Every request receives exactly one response. Responses can return in any order;
the requester matches them by id and tag. A requester must accept responses
without waiting for its own requests to be accepted. The bytes of a READ_DATA
response outside the request's mask are unspecified.

APB and interrupt
~~~~~~~~~~~~~~~~~

``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[11:0]``, ``i_pwdata[31:0]``,
``o_prdata[31:0]``, ``o_pready``, ``o_pslverr`` follow APB with a setup and an
access phase. ``o_pready`` is high from cycle 1 after reset on (see Reset), so
every access takes two cycles. ``o_pslverr`` is high only in the access phase of
a failing access. No APB output depends on an input of the same cycle.
``o_irq`` is high while any bit of ERR_STATUS is set whose IRQ_ENABLE bit is set.

AXI4 master
~~~~~~~~~~~

The five channels use the AXI4 names with ``o_``/``i_`` prefixes: AW (``awid``
7, ``awaddr`` 48, ``awlen`` 8, ``awsize`` 3, ``awburst`` 2, ``awcache`` 4,
``awprot`` 3, ``awuser`` 2), W (``wdata`` 256, ``wstrb`` 32, ``wlast``), B (``bid``
7, ``bresp`` 2), AR (as AW with ``ar``) and R (``rid`` 7, ``rdata`` 256,
``rresp`` 2, ``rlast``).

* Every burst is INCR with 32-byte beats (``AxSIZE`` 5), one to four beats, within
  one 128-byte line. ``AxLEN`` is the beat count minus one.
* ``ARID`` is the MSHR entry (0 to 127), with one read burst in flight per id.
  ``AWID`` is the write buffer entry (0 to 15), so at most 16 writes are
  outstanding. Write data follows the AW order.
* ``AxUSER`` carries the scope of the access (0 DIE, 1 DEVICE, 2 SYSTEM). A B
  response means the write is visible at that scope.
* ``AxCACHE`` is 0b0010 (normal, non-cacheable, non-bufferable, so B comes from
  the final destination) and ``AxPROT`` is 0b010 (unprivileged, non-secure, data).
* RRESP or BRESP of SLVERR or DECERR is an error; EXOKAY is treated as OKAY.

Port timing
-----------

Every port is synchronous to the rising edge of ``i_clk``, and the times below
count from that edge at the slice's clock port. The neighbours are expected on the
same clock tree as the slice, and each side of a port has 40% of the period.

==========  ========================================  =========================================
ports       latest change (setup)                     earliest change (hold)
==========  ========================================  =========================================
inputs      1000 ps after the edge, for the           230 ps after the edge, at both corners
            neighbour's launch, logic and wire
outputs     1500 ps after the edge, so 1000 ps        363 ps after the edge at the fast
            remain for the neighbour's wire, logic    corner, 645 ps at the slow corner
            and setup
==========  ========================================  =========================================

An input, ``i_rst_n`` included, must not change before 230 ps after the edge.
The registers behind the inputs see the edge only after the slice's own clock
insertion, and the layout repairs hold on the input paths against this figure
alone, so an earlier change can break their hold. A neighbour that drives an
input from a flop meets the requirement when its own clock insertion is at least
200 ps and its clock-to-output delay at least 30 ps at each corner. The
slice's own tree has a smallest insertion above 200 ps at both corners, so a
neighbour on a tree like it meets the requirement without padding.

A neighbour that captures an output must have its clock insertion plus its hold
time below the earliest change of that corner. The output figures are those of
the reduced layout (``make pnr``). At the fast corner they lie 6 ps below the
latest insertion of the slice's own tree (369 ps), so a neighbour on a tree like
the slice's needs hold padding on its side.

Requests
--------

Policies
~~~~~~~~

The policy of a request comes from the region table when the request is
accepted: the lowest-numbered enabled region whose pages contain the address
gives it, otherwise CTRL.DEFAULT_POLICY. The request keeps that policy until it
is answered, also when it waits in the replay queue.

=============  =================================  ===================================
policy         read                               write
=============  =================================  ===================================
write-back     served from the cache, a miss      written into the cache (allocating
               allocates a way and fills it       on a miss); never written
                                                  downstream except by eviction
write-through  as write-back                      written downstream, and into the
                                                  cache where the sector is valid
streaming      served from the cache where        as write-through, never allocates
               fresh, else fetched without
               allocating
uncached       served from the cache only where   as write-through, never allocates
               the sector is dirty, else fetched
               without allocating
=============  =================================  ===================================

The cache is looked up whatever the policy, so lines left behind by an earlier
policy stay coherent with later requests in the same slice. Dirty sectors left by
write-back are served and updated under every policy and written back at
eviction, and a pending entry allocated under an earlier policy still takes
merges of reads at its scope, except uncached reads, which never merge.

Reads
~~~~~

A read returns the 64-byte chunk. A read that a sector holding poison (left by a
failed fill) would serve under the scope rule below gets an error response. A
read at a scope that the sector cannot serve misses and fetches it again. A fill
that succeeds clears the poison of every sector it fetched when its entry
allocates a way (write-back and write-through policies) and is not superseded.
A no-allocate fill (streaming or uncached) leaves the poison in place. A read
that misses on a line listed in the failed-write table gets an error response
without a downstream read, until the table is cleared by software.

Scope of a read: a read at scope S is served from a valid sector only when the
sector is dirty, or S is DIE, or the line was filled at scope S or wider since
the last device or system acquire. DIE reads are served from any valid sector
because the slice is the die's coherence point.

Writes
~~~~~~

A write stores the bytes of its mask. The WRITE_ACK of a write-back write means
the write is performed in the slice. The WRITE_ACK of a write-through, streaming
or uncached write means it is in the slice's write buffer and ordered before any
later access to its line from this slice; it reaches memory later, and a release
waits for that.

Drops
~~~~~

A DROP removes the slice's copy of the sectors it names, so that the next access
to them is served from memory. A sector is named when at least one byte of it is
set in the request's mask over the 64-byte chunk, so a drop names one or both
sectors of the half that address bit 6 selects. For example, a mask of 0x1
names the first sector of the half, and a mask with one byte in each 32-byte part
names both. A drop with an empty mask is an
error, as for reads and writes. The scope of a drop has no effect, except that
the reserved scope is an error.

A drop is ordered like a write (see Where requests meet). Its point of order
is the T2 pass at which no MSHR entry of its line is pending. Before that it
waits in the replay queue and has no effect. At its point of order:

* Every named sector that is valid and dirty and not poisoned is written to
  memory through the write buffer, as at an eviction. The AW carries the line's
  scope on AWUSER, and the burst covers the written sectors only.
* Every named sector becomes invalid, and loses its dirty and poison bits. A
  poisoned dirty sector is dropped without a write and counted as at an eviction
  (ERR_STATUS.POISON_DROP, CNT_POISON_DROP). The drop itself is not answered
  with error for it.
* The line keeps its way, its other sectors, its scope and its epoch, also
  when no valid sector is left. Such a line is replaced later as any clean
  line is.
* Named sectors that are not valid, and a line that is not present, need
  nothing more. A drop never allocates a way or an MSHR entry and never reads
  memory.

A drop is answered with WRITE_ACK once every write of its line that reached the
write buffer before the drop was ordered has had its B, and its own write has
had its B. Such writes are the write-through, streaming and uncached writes, the
evictions, the clean walk's write-backs and the earlier drops of the line. A
drop with nothing to write and no such write outstanding is answered without
any AXI traffic. The answer carries an error only when the drop's own write had
a BRESP error, which is also handled as any BRESP error (see Errors). Errors of
the earlier writes it waits for are not reported to the drop; they go to the
releases that count those writes. The data of a WRITE_ACK is zero.

A drop with nothing to write still waits for the earlier writes of its line
before it is answered, but it is not itself a write that waits for a B. A
read of its line ordered after it does not wait for it, and it does not stop
the read from being served from evicted data (see Where requests meet).

A drop acts in the same way under every policy, because the cache is looked up
whatever the policy. In a streaming or uncached region it removes sectors left
behind by an earlier policy. A drop needs a free write buffer entry when it is
ordered, also when it has nothing to write, and holds that entry until its
answer has been taken at the response port.

Acquires and releases
~~~~~~~~~~~~~~~~~~~~~

An ACQUIRE at scope S is answered once every fill of scope S or wider that was
pending when it was ordered has completed; narrower fills neither delay it nor
take later reads at S. It closes those entries to further merging, and a DEVICE
or SYSTEM acquire advances the acquire epoch, so lines filled before it stop
being served to reads at DEVICE or SYSTEM scope (DIE acquires close every entry
and advance nothing). An acquire accepted in conservative mode closes and waits
for every pending fill.

An acquire at scope S is answered within 8 cycles of its acceptance when no fill
of scope S or wider (of any scope for a DIE acquire or one accepted in
conservative mode) is pending at its acceptance, or is allocated before its
answer for a request accepted before it. Busy fence slots and a full replay
queue do not change this. Cycles in which ``i_rsp_ready`` is low, and cycles in
which another ACQUIRE_ACK or RELEASE_ACK is taken, are not counted, because
fence acknowledgments that are ready together leave one per cycle in no fixed
order. An acquire that waits for a fill, or for a fence slot while its fills are
pending, has no such bound.

A RELEASE from requester r at any scope is answered once every write that r had
issued before the release was accepted is performed (write-back) or acknowledged
downstream (write-through, streaming, uncached), and every drop that r had
issued before it has been answered. Writes and drops accepted after the
release are never counted for it, so their errors go to a later release. A
release whose counted writes and drops include one that ended with a BRESP
error is answered with error. Releases of one requester are answered in the
order they were accepted.

A requester can have up to three releases outstanding (accepted and not yet
answered). A fourth release of that requester is accepted but waits in the port
stage until one of them is answered, and the requests behind it wait too, except
acquires. Ready falls once the stage is full. Those answers never wait for the
request port.

Epoch scrubber
~~~~~~~~~~~~~~

A line is fresh for a DEVICE or SYSTEM read only while its epoch equals the
acquire epoch G, and G has 16 bits, so a line left alone for 65,536 device or
system acquires would compare fresh again. The scrubber prevents this. It visits
the sets in order (0, 1, ..., 255, 0, ...), and a visit sets to DIE scope every
line of the set whose epoch differs from G. The line keeps its data, valid,
dirty and poison bits and its epoch, and such a line already misses for DEVICE
and SYSTEM reads, so a visit changes no response at the time it is made.

Visits are counted against G. With V the number of visits made since reset,
modulo 512:

* a visit is due while V differs from G[15:7], that is once per 128 device or
  system acquires (DIE acquires do not count);
* a visit is overdue while (G[15:7] - V) modulo 512 is 2 or more, that is when a
  second visit has become due before the first was made.

A full sweep of the 256 sets therefore takes 2^15 acquires, and no line can reach
the next wrap of G to its own epoch without a visit in between.

From the cycle after a visit becomes due, it takes S0 ahead of every other
request at the first cycle S0 can take one, and passes T1 and T2 like a lookup of
its set. S0 takes no request in that cycle or the next, and the port stage goes
on accepting requests while it has room. While a visit is overdue, a DEVICE
or SYSTEM acquire that reaches the point of order waits in the replay queue and
is ordered after the visit. Only the requests already between S0 and T2, and one
taken in the cycle the visit becomes due, can be ordered ahead of a due visit, so
a visit never becomes overdue in the slice as built, and the 8-cycle answer of an
acquire with an empty wait holds whatever the traffic.

Merge modes
~~~~~~~~~~~

``CTRL.MERGE_MODE`` selects one of three modes:

* Scoped (0): a read at S merges into an open pending entry of its line whose
  scope is S or wider, and acquires wait as above.
* Conservative (1): as scoped, but every acquire closes and waits for every
  pending fill.
* No merging (2): every entry is born closed, so every miss has its own entry.
  Acquires wait as in scoped mode.

A mode write takes effect for acquires accepted, and for allocations ordered, from
the cycle after its access phase. An acquire accepted before the write keeps the
old mode, also when it is ordered after the write. Entries already pending keep
their closed state, so an entry opened before a change to no merging still takes reads at its scope until
it fills or an acquire closes it, and an entry born closed stays closed after a
change back. An acquire waits for the fills it counted when it was ordered, and
a later mode write does not change that set.

Fair admission
~~~~~~~~~~~~~~

A requester's group is bits [5:2] of its id, so there are 16 groups. While any
request waits in the replay queue for an MSHR entry, new misses join the queue
behind it, and the admission arbiter promises each entry that frees to one
waiting request, which then replays and takes it. The arbiter hands out entries
by a cyclic reservation scheme, adapted from section 3.2 of the reference
document on fair contention resolution for input-buffered ATM switches:

* Time is divided into fairness periods of FAIR_PERIOD cycles, and each group
  counts the entries allocated for its requests (the events of CNT_ALLOC). An
  allocation in the last cycle of a period counts for that period.
* At the end of a period the threshold is the largest of the 16 counts. A group
  below it receives credits equal to its deficit, capped by its backlog (its
  requests waiting in the replay queue for an entry, not yet promised one, in the
  first cycle after the period), and its count restarts at minus its credits. The
  other counts restart at zero.
* A group with credits may allocate while any free entry is not promised to a
  waiting request, and each allocation uses one credit. For a waiting request
  the credit is used when the entry is promised, and a request that then does
  not allocate does not give it back. A group without credits allocates only
  while the free entries exceed the promised entries plus the sum of all
  outstanding credits.
* Among waiting requests the arbiter serves the groups with credits first, and
  rotates among the groups in each of the two sets.
* Credits lapse at the end of the period after the one that earned them. They
  are computed in the five cycles after the period's last cycle and can be used
  from the sixth, and until then no group holds credits. A period end within those
  five cycles drops the credits in computation, so a FAIR_PERIOD below 6 gives no
  credits.

The same rule holds for a new miss while no request waits: it allocates at once
when its group may allocate, and otherwise waits in the pipeline for up to 8
cycles or joins the queue. The first period starts after reset. A FAIR_PERIOD
write applies from the second cycle after its access phase, to the running
period, which ends once it has lasted the new number of cycles, or at once when
it has already lasted longer.

A group's fair share in a window of cycles is its max-min fair share of the
entries allocated in that window. A read waits for an entry while it is ready at
its requester to be offered at the request port or accepted and unanswered, and
no downstream read of its line at its scope or wider is in flight (from its AR
to its last R beat). A read served from the cache never waits for an entry. A
group is backlogged in a window when it has a read waiting for an entry in every
cycle of the window. The demand of a backlogged
group is unbounded, and the demand of any other group is the number of entries
it allocated in the window. The allocations of the window are divided by
water-filling: every group receives the same level, or its demand where that is
lower, and the level is set so that the shares add up to the window's
allocations. Use case 4 accepts a window when every group's allocations lie
within 10% of its share, rounded up to a whole allocation.

Replay service
~~~~~~~~~~~~~~

A request that cannot proceed at T2 waits in the replay queue (35 places) until
its wake condition holds, and then replays through S0 to T2. Reads, writes,
drops and releases from the request port use at most 32 of the places, and the
other three are kept for acquires that T2 may send back to wait.

An acquire needs no place when T2 is sure to take it. That is the case when, in
the cycle S0 would take it, its wait is empty, no scrubber visit is overdue (or
it is a DIE acquire), the fence engine has room for its acknowledgment, and no
read or write is between S0 and T2, because only reads and writes can allocate
an entry ahead of it. When only such reads or writes keep an acquire with an
empty wait out of S0, S0 takes no replay and no walk visit until they have
passed T2. A bad acquire is answered at T2 without the fence engine and needs no
place either. Any other acquire needs a place for itself and for every request
between S0 and T2, and waits in the port stage while three acquires wait in the
queue. An acquire with an empty wait leaves the port stage ahead of such an
acquire. Only acquires take the kept places, so no request waiting in the queue
keeps an acquire with an empty wait out of S0. When both places of the port stage
hold acquires that wait for a place, ready is low, so a further acquire is taken
only once one of them leaves. A release waits in the
port stage while the 32 places are taken. With the 16 write buffer entries, the slice thus holds 48
waiting writes and one more in the port stage, and an acquire behind them is
still accepted, and it overtakes that write in the port stage. Behind 50 or more
such writes the port stage is full as well, and because ready does not depend on
the request, an acquire is taken only once a B frees a write buffer entry. The
queue keeps its requests in one service order. A request joins it at the back
when it is queued, and again each time T2 sends it back to wait, also when its
wake condition already holds. A queued request is ready when its wake condition
holds and no request queued before it holds it back by the rules of Where
requests meet (a request of its line from its group, a write to its line from
any group, or an earlier release of its requester). These rules follow the order
in which the requests were queued, which the service order never changes, so a
request sent back by T2 still holds back every request it held back before. The
ready request nearest the front of the service order is offered to S0.

A request that stays ready is taken by S0 within 36 cycles (RQ_ENTRIES + 1) in
which S0 is open to a replay, counted from the first cycle it is ready, whatever
the other queued requests and T2 do. S0 is closed to replays, for example, in a
cycle in which it takes a set visit, a walk visit or a fence from the port, or
in which an acquire at the port waits for the reads and writes between S0 and T2
to pass, and such cycles do not count. The bound holds also when requests ahead
of it are sent back by T2 with their wake condition true as often as the pipeline
allows, because a request sent back goes behind it and can pass it at most once
during its wait. The bound does not cover the time a request is held back. That
time ends when the earlier request of its line leaves the queue, which depends on
that request passing T2.

Leaving write-back
~~~~~~~~~~~~~~~~~~

Write-back regions are private to the die, so their dirty sectors must reach
memory before an address stops being write-back and remote agents write it. The
slice does this with a clean walk and reports it in CTRL.CLEAN_BUSY.

A clean walk starts on the register writes that can move an address out of
write-back:

* a REGION_CTRL(r) write while region r is enabled as write-back, or a
  REGION_CTRL(r) write with ENABLE set and a POLICY other than write-back;
* a CTRL write with a DEFAULT_POLICY other than write-back while DEFAULT_POLICY
  is write-back.

No sector can be dirty before the first write is accepted after reset, so until
then these writes start no walk and CLEAN_BUSY stays clear.
Otherwise CLEAN_BUSY is set from the cycle after the access phase of such a
write, so a read whose setup phase follows the write already sees it. The walk
then runs in three steps:

1. Drain. The walk waits until every write accepted before it started, of any
   policy, has passed the point of order, and every MSHR entry that took a write
   as a write target before then has been freed. Requests with the old policy
   can then no longer make a sector dirty. An entry that handed its write
   targets over by a supersede is freed only after the superseding fill has
   made their sectors dirty (see Superseding), so the drain also waits for that
   fill.
2. Walk. The walk visits the 256 sets in order and takes every valid line with
   dirty sectors whose address has a policy other than write-back under the
   region table of the moment. The line's dirty sectors that are not poisoned are
   written to memory through the write buffer as at an eviction (AWUSER is the
   line's scope), every dirty bit of the line is cleared, and the line stays
   valid with its data, scope and epoch. A poisoned dirty sector is dropped and
   counted as at an eviction (ERR_STATUS.POISON_DROP, CNT_POISON_DROP).
3. Completion. CLEAN_BUSY clears in the cycle after the last B of the walk's
   write-backs and of the evictions and drop write-backs allocated up to the
   walk's last visit, because they write back the dirty sectors of their line
   as the walk would. The change is complete when CLEAN_BUSY reads 0, and remote agents may
   write the region only from then on.

Requests are accepted and served throughout the walk:

* Each walk visit takes S0 for two cycles (the visit and an empty cycle behind
  it), after a due scrubber visit and after an ACQUIRE or RELEASE at the head of
  the port stage, and ahead of replays and the other requests of the port. The
  next visit enters S0 no earlier than the fourth cycle after the one before, so
  the walk takes at most two S0 cycles in four.
* A visit that finds a line with dirty sectors looks up the line's policy, and
  the next visit of the same way writes the line back or passes it. When the way
  holds another line by then, the walk passes the way all the same. The line it
  looked up has been evicted, and the eviction wrote back its dirty sectors, while
  a line allocated after the drain can be dirty only at an address that is still
  write-back. A visit moves on to the first way at or after its own that holds
  dirty sectors, so a set with none takes one visit. A set takes at most two
  visits for each of its 16 ways, whatever the traffic, besides the visits
  repeated while a line waits for a write buffer entry.
* When a line to be written back finds every write buffer entry busy, S0 takes
  no request other than an ACQUIRE or RELEASE until a later visit of the walk has
  taken the next entry to be freed or found the line gone, because write-through
  writes could otherwise keep the buffer full. The port stage goes on accepting
  requests meanwhile. Acquires and releases leave it as usual, so ready falls
  only once the stage holds two requests that S0 cannot take, and an acquire
  keeps its 8-cycle answer.
* Requests keep the policy they captured at acceptance. A write-back write
  accepted before the change is performed in the cache and is then written back
  by the walk. A request accepted after the change uses the new policy.
* Until the walk has cleaned a sector, a read of any scope is served from it as
  from any dirty sector. A write-through, streaming or uncached write to such a
  sector updates it and is written downstream, and the walk later writes back the
  whole sector. Memory receives the two writes in the order the slice issued
  them.
* A BRESP error on a walk's write-back is handled as on an eviction, and the walk
  still completes.
* A write that starts a walk while one is running restarts it. The drain is
  repeated for the writes accepted up to the new write, the walk starts again at
  set 0, and CLEAN_BUSY stays set until the restarted walk is complete. Register
  writes that start no walk leave a running walk alone.
* A reset abandons the walk and clears CLEAN_BUSY, and dirty data is lost with
  the rest of the slice.

The walk completes within a bound that holds under any traffic. The bound is
counted from the end of the drain, which is the cycle in which the walk may make
its first visit. When no write is in flight or held by an MSHR entry as a write
target, and none is accepted in the access phase of the write that starts the
walk or in the two cycles after it, the drain ends in the fifth cycle after that
access phase.

From the end of the drain, CLEAN_BUSY clears after at most 32,768 counted
cycles. This is four cycles for each visit, with at most two visits of each of
the 16 ways in each of the 256 sets. The cycles in which the walk waits on
something outside it are not counted:

* cycles in which the walk's next visit is due and S0 does not take it, or a
  visit in S0, T1 or T2 does not move on because T2 holds. A due scrubber visit,
  an ACQUIRE or RELEASE at the head of the port stage, a request that holds T2
  for up to 8 cycles for an MSHR entry, a tag write pause and a data path without
  room for another command cause such cycles. The data path runs out of room when
  the response port stalls or its banks are busy with fills. Note that a stream
  of nothing but acquires and releases, one taken in every cycle S0 is open,
  keeps the walk waiting for as long as it lasts;
* cycles in which a visit of a restarted walk is still in the pipeline;
* cycles in which a line waits for a free write buffer entry, from the cycle
  after the visit that found none up to and including the T2 cycle of the visit
  that takes one or finds the line gone;
* cycles after the walk has left the last set, in which it waits for B.

The last two depend on the write buffer's B latency. Let L be the largest number
of cycles from the allocation of a write buffer entry to the first cycle in which
it can be allocated again. A wait for a free entry then lasts at most L + 3
cycles, not counting cycles of the first kind, and the wait after the last set
lasts at most L cycles.

Visibility rule
---------------

The scoreboard accepts a read's data byte by byte when the value is allowed by
these rules:

* It is no older than the newest write to that byte that was acknowledged before
  the read was accepted.
* It is no older than a remote write released at scope S, when the requester
  was answered for an acquire at a scope A of S or wider that it issued after the
  release, and reads at A or wider. A SYSTEM acquire gives no guarantee for
  DEVICE reads, because DEVICE entries issued before the release stay open to
  DEVICE reads.
* It is never a value written after the read's response, nor one written by the
  requester's own writes issued after the read.
* It is no older than a remote write that had its B before a drop of the byte's
  sector was accepted, when the read was accepted after that drop was answered.
  The read is then served from memory or from a fill issued after the drop.

Where requests meet
-------------------

The slice orders requests to one line at a single point of its pipeline (T2).
The outcome of every meeting seen at the ports:

* Two requests to one line from one group are ordered in acceptance order.
  Requests of different groups, or to different lines, can take effect in either
  order when one of them waits, and the order between them is free.
* A read after a write acknowledged to any requester sees the write.
* A write from any group to a line whose earlier write waits in the replay queue
  is ordered after it; a read of that line from any group waits behind the queued
  write, so a write to a polled flag proceeds in bounded time.
* A write to a sector whose fill is pending either joins the pending entry or
  waits for the fill. A write-back write joins the line's allocating entry as a
  write target only when that entry fetches every sector the write touches and
  none of them is valid in the line, so none of its bytes can be read before
  the fill ends. It is answered when the fill that carries its bytes into the
  line completes, with that fill's status. Every other such write waits. A
  fill never overwrites a byte written after its read was issued.
* A write-back write takes effect all at once. When it must fetch a sector
  of a present line and also touches a sector that is valid there, it starts
  the fill without becoming a target of it, waits for that fill, and then
  writes all its bytes in one step. It is answered then, as a write into
  valid sectors.
* A write to a sector that a pending read will read from the array waits for
  that read to be answered, so a read never returns its own requester's later
  write.
* A write to a sector that an open no-allocate entry of its line took from the
  cache as a copy waits for that entry. Reads that merge into the entry are
  answered with the copy, so a read accepted after the write's answer must
  not find the entry open.
* Reads of one line at one scope merge into one pending entry while it is open:
  at most one downstream read per line, scope and acquire epoch.
* A read that misses and finds no open pending entry of its line at its scope
  or wider that holds its sectors starts a new downstream read of the line,
  also while an older one is outstanding. The new entry is made at the read's
  point of order and its AR is not held back by the older fill. In a
  write-back or write-through region the new entry takes over the cache
  update from the older pending entries of the line, as set out in
  Superseding below, so the cache ends with the newest data whatever the
  order of the R responses.
* A read never merges into an entry that a newer entry of its line has taken
  over. A read that follows its own requester's write-back write, which joined
  the newer entry, therefore sees that write.
* A read that does not allocate and cannot merge (an uncached read, or a
  streaming read with no open entry to join), and a read that would merge into
  an open no-allocate entry, waits while an entry of its line holds write
  targets in a sector it needs. Those bytes are only in the cache until a fill
  completes, and a no-allocate entry answers with data read before them. This
  happens only after a region's policy has changed while its lines had pending
  entries.
* Evictions and write-through writes to one line reach memory in the order the
  slice issued them. A downstream read is not issued while a write to its line
  waits for its B, unless it is served from evicted data as below. The read is
  checked against the writes that wait for their B when its entry is queued for
  issue and in every cycle while it waits. These are every write of the line
  that the slice issued before the entry was queued, and can include a later
  write to sectors the read does not fetch, which the read then also waits for.
  A later write to sectors the read does not fetch can reach memory before or
  after the read, and a later write to a sector it fetches waits for the read's
  entry.
* A read is served from evicted data when the newest write of its line that
  waits for its B is an eviction or a clean-walk write-back holding at least
  one sector that the read's entry fetches, and no other write of the line
  that waits for its B holds one of the entry's other sectors. The sectors
  that the eviction holds are taken from its data, and the other sectors are
  read downstream at once, without waiting for its B. The entry's fill, and
  with it every target, completes when both parts are in. Until these
  conditions hold the read waits as above. A read that needs such a downstream
  read also waits while the downstream read of an earlier one is outstanding,
  because the slice serves one at a time.
* The downstream read of the other sectors runs from the first to the last of
  them, so it can cover sectors that the eviction is writing. Their R beats are
  dropped, and the eviction's AW strobes only the sectors it holds. The rule
  that no fill overtakes the write-back of its line is therefore kept per byte:
  a read never takes from memory a byte that an earlier write of its line
  still holds.
* A read that waits for the B of writes of its line completes as a failed fill
  and is never issued downstream when a BRESP error of its line arrives while
  it waits, whichever write of the line the error belongs to. This includes a
  read that could be served from evicted data but whose forward has not
  started, for example because another read's downstream read is outstanding.
  A read that was allocated before the failure and reaches issue while its line
  is in the failed-write table ends the same way, whatever its order against
  the write. When the table was full and the line was not entered, a read that
  reaches issue after the B is issued as usual.
* From the start of its forward, a read served from evicted data keeps that
  data, and the downstream read of its other sectors is issued whatever BRESP
  errors of its line arrive and whatever the failed-write table holds. No write
  of the line that holds one of those sectors waits for its B at that point,
  and a later write to them waits for the read's entry, so that downstream read
  never reads bytes of a failed write. The exception is an SLVERR or DECERR on
  that downstream read, on any beat including a dropped one: the whole fill
  fails as in Errors, and the sectors taken from the eviction are poisoned with
  the others.
* A fence and an earlier request of its requester: the fence does not wait for
  reads; the release waits for writes and drops as above.
* A drop is ordered as a write. It follows every earlier request of its line
  and group and every earlier queued write or drop of its line from any group,
  and a later request of its line from any group waits behind a queued drop.
* A drop waits in the replay queue while any MSHR entry of its line is pending
  (allocated and not yet freed), and is ordered again once that entry is
  freed. This covers entries that fetch a named sector, read targets that
  will read one from the array, write-target bytes, superseded entries and
  entries that handed their write targets over. It also covers no-allocate
  entries that copied a named sector at allocation, because a later read
  could otherwise merge into such an entry and take the copy. While the drop
  waits, later requests of its line wait behind it (above), so the line's
  entries drain.
* A read ordered after a drop finds the named sectors invalid. Its downstream
  read waits for the B of the drop's write, as for any write of its line, so it
  returns the written-back bytes or a later value. A write ordered after a drop
  is performed on the line as it is left by the drop.
* A drop and a read, write or drop of another group that is not yet ordered can
  take effect in either order, as for any two requests of different groups.
* A drop that meets a line in the failed-write table is carried out as usual
  and leaves the table alone. Reads that miss on the line still get an error.
* A drop never waits for the clean walk or the epoch scrubber. A walk visit that
  finds the line's dirty sectors gone writes back nothing for them, and a drop
  write-back is counted for the walk's completion as an eviction is.

Superseding
~~~~~~~~~~~

Superseding applies when a read in a write-back or write-through region
allocates an entry N while its line has an older allocating entry O whose
last R beat has not arrived before N's point of order and which no other entry
has taken over. A last beat in the cycle of N's point of order counts as
arriving after it.
This happens, for example, when a DEVICE read misses on a line whose DIE
fill is pending. N takes over O at N's point of order. The rule is the same
whether O has taken none, some or all but the last of its R beats, and
whether or not the line has write-back writes waiting in O as write targets.

* N fetches every sector that O fetches, except sectors that are dirty in the
  line, together with its own sectors. Its AR is issued as for any new entry.
* O is closed at once. Its own targets, which all joined O before N's point of
  order, are answered by O in list order once O's last beat is taken. When O
  has write targets, their bytes reach the line only through N, so O answers
  its targets only after N's last beat has been taken as well. When a third
  entry N2 supersedes N in turn, O and N both wait for N2's last beat instead.
  A write target is thus never answered before the line holds its bytes as a
  valid, dirty sector. A read
  target of O receives, for each sector O fetched, O's R data, except bytes
  written by a write-back write that joined O or an older entry of the line as
  a write target before N's point of order, which it receives as written. For
  every other sector it receives the line's contents at N's point of order.
  A write target of O is answered with WRITE_ACK, with the error status given
  below.
* R beats of O that arrive from N's point of order on, including one in the
  same cycle, are not written to the cache. Beats that arrived before it are
  written to the cache, in sectors that stay invalid until a fill completes. N's fill writes every sector it fetches,
  keeping the bytes of every write target of the line, and its completion sets
  the line's scope and epoch from N, makes the fetched sectors valid and the
  sectors holding write-target bytes dirty. O's completion changes neither the
  tag state nor the data of the line. Either fill can end first, and the line
  holds N's data with the write-target bytes in both orders.
* Dirty sectors are fetched by neither entry and keep their data. O's targets
  receive them as they were at N's point of order, and later writes to them do
  not wait for O.
* A later write-back write to a sector that either entry fetches joins N as a
  write target under the rule of "Where requests meet". It waits instead when
  it also touches a valid sector or a sector that N does not fetch, or when a
  read target of N covers one of its sectors.
* An entry that a write-back write started before writing (see "Where requests
  meet") holds no bytes and answers nothing for that write. It is superseded
  like any other, and the write then waits for N as well.
* An acquire ordered before N's point of order still waits for O's fill, and
  one ordered after it waits for both when both are of its scope or wider.
* A write target of O takes its status from the fill that carries its bytes
  into the line (N, or the newest entry of a chain of supersedes), never from
  O's fill. When that fill succeeds, the write is answered OKAY and later
  reads see its bytes, also when O's fill returned SLVERR or DECERR. When that
  fill returns SLVERR or DECERR, the write is answered with an error and takes
  no effect. Every sector it touches is fetched by that fill and is poisoned,
  so reads of them get an error response until a full-sector write clears the
  poison, and an eviction drops them.
* SLVERR or DECERR on O gives every read target of O an error response and
  poisons nothing. SLVERR or DECERR on N gives every target of N an error
  response and poisons every sector N fetched, including the sectors holding
  write-target bytes of O.
* A read target of O takes O's status, because its data comes from O's fill.
  It also gets an error response when the fill that carries the write-target
  bytes returned an error and the half line it reads has a sector holding
  write-target bytes, because its data then holds bytes of a failed write.
* A third entry that supersedes N takes over N in the same way, and with it
  the write-target bytes that N took over from O.

Errors
------

=========================================  ====================================================
event                                      outcome
=========================================  ====================================================
unknown op (5 to 7)                        READ_DATA response with error; no other effect
reserved scope (3)                         the op's own response with error; no other effect
read, write or drop with an empty mask     the op's own response with error; no other effect
SLVERR or DECERR on a fill                 every target of the entry gets an error response;
                                           sectors brought by an allocating fill are poisoned;
                                           ERR_STATUS.RD_ERR, CNT_RD_ERR; this holds for an
                                           error on a beat that is dropped because the sector
                                           came from evicted data, and such a fill poisons the
                                           sectors taken from the eviction too
the same on the fill of a superseded       its read targets get an error response; its write
entry that handed write targets over       targets do not, and take the status of the fill
                                           that carries their bytes (see Superseding)
the same on the fill of an entry that      the write targets of every superseded entry whose
took write targets over by a supersede     bytes it carries also get an error response and
                                           take no effect, and so do the read targets of
                                           those entries whose half line holds write-target
                                           bytes (see Superseding)
a write answered with an error             no effect: no read answered OKAY returns its
                                           bytes
a write answered OKAY                      every read accepted after the answer and answered
                                           OKAY returns its bytes until another write
                                           overwrites them
read that a poisoned sector would serve    error response
full-sector write to a poisoned sector     clears the poison
write-back write that covers part of a     error response, and no byte of the write is
poisoned sector                            written in any sector, and the poison stays
eviction of a poisoned dirty sector        the sector is dropped; ERR_STATUS.POISON_DROP,
                                           CNT_POISON_DROP
BRESP error                                ERR_STATUS.WR_ERR, CNT_WR_ERR, the line enters the
                                           failed-write table (or ERR_STATUS.FWT_FULL when the
                                           16-line table is full); a release waiting on the
                                           write is answered with error
the same on a drop's own write             the drop's WRITE_ACK carries the error, and so does
                                           a release that counts the drop
drop of a poisoned dirty sector            the sector is dropped without a write; ERR_STATUS.
                                           POISON_DROP, CNT_POISON_DROP; the drop is answered
                                           without error
BRESP error with reads of its line         each such read entry completes as a failed fill
waiting for a B (see Where requests meet)  without a downstream read: every target gets an
                                           error response, and an allocating entry poisons
                                           the sectors it was to fetch; counted as the write
                                           error only, not in RD_ERR or CNT_RD_ERR
read miss on a failed-write table line     error response, no downstream read
=========================================  ====================================================

Reset
-----

There is one clock domain, so a reset resets the whole slice. The downstream
interconnect is reset together with it and transactions in flight are dropped.
All registers return to their reset values, and counters, error status and the
failed-write table are cleared.

No port takes a transfer while ``i_rst_n`` is low: ``o_req_ready``, ``o_pready``,
``o_rready`` and ``o_bready`` are low, and so is every output valid. We count the
first cycle with ``i_rst_n`` high after reset as cycle 0.

=========================  ==================================================
port                       first cycle it takes a transfer
=========================  ==================================================
request (``o_req_ready``)  cycle 257
APB (``o_pready``)         cycle 1, the access phase of a setup in cycle 0
AXI R and B                cycle 1
response                   no response is offered before a request is answered
=========================  ==================================================

The slice clears its tag array by a walk of 256 cycles (cycles 0 to 255), and
``o_req_ready`` first rises in cycle 257, one cycle after the walk, because it is
a register. A request offered from cycle 0 on is held by the requester under the
valid/ready rule and accepted in cycle 257. An acquire accepted then, with no
fill pending, is answered in cycle 262 while the response port is free.

An APB access whose setup phase falls in reset completes after reset and has no
effect (a read returns zero).

Registers
---------

APB, 32-bit registers at byte offsets. An access to an unmapped offset, or a
write to a read-only register, sets PSLVERR; such a read returns zero and such a
write has no effect. Bits outside the listed fields read as 0, and writes to them
are ignored.

=================  ========================  ======  =============================================
offset             name                      access  fields (reset value)
=================  ========================  ======  =============================================
0x000              ID                        RO      0x425A4D01
0x004              CTRL                      RW      [1:0] MERGE_MODE (0 scoped, 1 conservative,
                                                     2 no merging, 3 as 1; reset 0), [5:4]
                                                     DEFAULT_POLICY (0 WB, 1 WT, 2 STREAM, 3 UC;
                                                     reset 0), [8] CLEAN_BUSY (read-only, a
                                                     clean walk is running; reset 0)
0x008              FAIR_PERIOD               RW      [15:0] cycles per fairness period (reset
                                                     512; 0 acts as 1, see Fair admission)
0x00C              ERR_STATUS                RW1C    [0] RD_ERR, [1] WR_ERR, [2] POISON_DROP,
                                                     [3] FWT_FULL; sticky (reset 0)
0x010              IRQ_ENABLE                RW      bits as ERR_STATUS (reset 0)
0x014              FWT_CTRL                  RW      write 1 to [0] clears the failed-write
                                                     table; reads [4:0] lines in the table
0x018              CNT_CTRL                  WO      write 1 to [0] clears every counter;
                                                     reads 0
0x020              CNT_MERGE                 RO      requests merged into a pending entry
0x024              CNT_ACQ_STALL             RO      cycles from acceptance to acknowledgment,
                                                     summed over acquires
0x028              CNT_RD_BYTES_LO           RO      downstream read bytes [31:0] (32 per R
                                                     beat); a read snapshots the high half
0x02C              CNT_RD_BYTES_HI           RO      [63:32] as snapshotted
0x030              CNT_WR_BYTES_LO           RO      downstream write bytes [31:0] (32 per W
                                                     beat); a read snapshots the high half
0x034              CNT_WR_BYTES_HI           RO      [63:32] as snapshotted
0x038              CNT_RD_ERR                RO      read bursts that ended in error
0x03C              CNT_WR_ERR                RO      B responses with an error
0x040              CNT_POISON_DROP           RO      lines whose poisoned dirty sectors were
                                                     dropped
0x080 + 4g         CNT_ALLOC(g), g 0..15     RO      MSHR entries allocated by group g
0x100 + 0x20r      REGION_BASE_LO(r), 0..7   RW      [31:12] base address bits 31:12 (staged,
                                                     reset 0)
0x104 + 0x20r      REGION_BASE_HI(r)         RW      [15:0] base address bits 47:32 (staged,
                                                     reset 0)
0x108 + 0x20r      REGION_LIMIT_LO(r)        RW      [31:12] bits 31:12 of the last 4 KiB page
                                                     (staged, reset 0)
0x10C + 0x20r      REGION_LIMIT_HI(r)        RW      [15:0] bits 47:32 of the last page (staged,
                                                     reset 0)
0x110 + 0x20r      REGION_CTRL(r)            RW      [0] ENABLE, [5:4] POLICY; a write commits
                                                     the staged base and limit with these fields
                                                     in one cycle (reset 0)
=================  ========================  ======  =============================================

A write of 1 to an ERR_STATUS bit clears it at the end of the access phase, and
an event of that bit taken in the same cycle leaves it set. WR_ERR takes a BRESP
error in the cycle after the B, so a B with an error from the cycle before the
access phase on leaves WR_ERR set, and one from two cycles before it or earlier
is cleared.

A FWT_CTRL clear empties the failed-write table at the end of the cycle after its
access phase, and the line of a B with an error from the access phase on enters
the table after the clear. A read miss looks the table up when it reaches the
downstream read issue, at the earliest in the third cycle after its acceptance,
so read misses accepted from the cycle before the access phase on no longer find
the cleared lines, and an earlier one finds them only if it reached the issue
before the table was emptied. FWT_CTRL returns the emptied table's count to a
read whose setup phase is two cycles after the access phase or later, and the old
count to one whose setup phase is in the cycle after it.

Counters are 32 bits and wrap, except the byte counters, which have 64 bits.
A counter takes an event one cycle after it happens, so a read returns the events
up to the second cycle before its setup phase. A CNT_CTRL clear drops every event
before its access phase and counts the events from that cycle on. The events are:

===================  ==============================================================
counter              event
===================  ==============================================================
CNT_MERGE            a request joins a pending MSHR entry as a target instead of
                     allocating one: a read merging into an open entry of its line
                     at its scope or wider (also when it adds sectors to a
                     no-allocate entry not yet issued), or a write-back write
                     joining an open allocating entry as a write target. A request
                     counts once, in the cycle it joins, however often it waited
                     before.
CNT_ACQ_STALL        an ACQUIRE (of any scope, reserved included) is open: it adds
                     one in every cycle after the cycle of its acceptance up to and
                     including the cycle its ACQUIRE_ACK is taken, so an acquire
                     accepted in cycle a and answered in cycle r adds r - a.
CNT_RD_BYTES         an R beat is transferred (RVALID and RREADY), whatever its
                     RRESP: 32 bytes. Fills served from the write buffer have no R
                     beats and add nothing.
CNT_WR_BYTES         a W beat is transferred, whatever its strobes: 32 bytes.
CNT_RD_ERR           the slice completes the fill of a read burst that had SLVERR
                     or DECERR on any beat (one event per burst, a few cycles after
                     its last R beat).
CNT_WR_ERR           a B response with SLVERR or DECERR is transferred.
CNT_POISON_DROP      an eviction, a clean-walk visit or a DROP drops one or more
                     poisoned dirty sectors of its line (one event per line).
CNT_ALLOC(g)         an MSHR entry is allocated for a request of group g: a read
                     miss under any policy, or a write-back write that must fetch
                     the rest of a partly written sector. Merges, write targets,
                     hits and full-sector writes allocate none.
===================  ==============================================================

Reads of staged registers return the staged value, and writes to them change
nothing that requests see. A REGION_CTRL write replaces the region's base,
limit, enable bit and policy in one cycle, so no request sees a mix of old and
new fields. It takes effect for requests accepted from the cycle after its access
phase, and requests already accepted keep their policy until they are answered.
A CTRL write changes DEFAULT_POLICY with the same timing.

The register header ``include/bzm_regs.h`` gives these offsets, fields and
encodings to software and to the testbench.

Limits of this release
----------------------

The features of the requirements are built. The remaining misses of the stated
figures are listed in the README, section "Known issues".
