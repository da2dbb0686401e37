Microarchitecture and unit interfaces
=====================================

The slice is one clock domain. Requests pass the port stage, a front-end stage (S0)
and a two-stage tag pipeline (T1, T2). T2 is the point of order: every decision about a request is
taken there, in one cycle, and takes effect at the end of that cycle. The unit
records passed between the units are defined in ``bzm_pkg`` and the wiring is in
``bzm_top``.

Pipeline timing
---------------

* Port stage (``bzm_req_port``): two places that take the request port into
  flops. The region lookup, the drain generation and the merge mode bit
  (``req.wait_all``, set in conservative mode and for code 3) are taken here, in
  the acceptance cycle, and kept with the request.
* S0: ``bzm_req`` picks one request (a scrubber visit, then a fence from the
  port stage, then a clean visit, then a replay from ``bzm_fair``, then the port
  stage), writes write data into the write data buffer and reads the tag array
  for its set.
* T1: tag array out, 16-way compare. ``bzm_req`` drives ``lookup`` with the
  request that will sit in T2 in the next cycle. ``bzm_mshr``, ``bzm_fair`` and
  ``bzm_wb`` register their compare results for it.
* T2: ``bzm_req`` decides from the tag state, ``mshr_t2``, the fence result, the
  queue order and the free counts, and issues at most one of each command:
  MSHR allocate or merge, data command, write buffer allocation, fence, queue
  update, write completion.

Every unit presents its T2 result as computed from its state at the start of the
cycle, that is after every update of earlier cycles. A unit that registers a
compare on ``lookup`` in cycle t must correct it for the updates of cycle t (an
allocation on the same line, above all) so that T2 in cycle t+1 never misses them.

Within one cycle the T2 decision is ordered before the fill and walk events of the
same cycle:

* a merge into entry E in the cycle E's last beat is accepted is still a merge,
  and its target is answered by E's walk;
* an acquire that marks entry E in the cycle E fills still counts E, and E's fill
  decrements the new slot in that cycle;
* an entry freed in the cycle T2 names it for a wake-up counts as freed for that
  wake-up;
* a supersede of entry E in the cycle a beat of E is taken counts ahead of the
  beat, which goes to E's fill buffer line alone.

Request record and decisions (bzm_req)
--------------------------------------

``req_t`` carries the raw op, scope, line address, half (address bit 6), byte
mask, write data buffer slot, requester id, tag, the policy captured at
acceptance and the colour taken in S0 (the colour a write counts against, or the
colour a release waits on). ``need`` is the set of sectors the mask touches and ``full``
those it covers whole.

The tag entry of a way holds a line-valid bit, the tag, per-sector valid, dirty
and poison bits, and the line's freshness scope and epoch (64 bits). A valid
sector is fresh for a read at scope S when it is dirty, or S is DIE, or the line
scope is at least S and the line epoch equals the acquire epoch G. Under the
uncached policy a read is served only from dirty sectors.

T2 outcomes:

* Bad request (unknown op, reserved scope, empty mask): error answer through a
  ``DCMD_RESP`` data command, no other effect.
* Read, every needed sector fresh: ``DCMD_READ`` answers it. A needed sector that
  is poisoned gives an error answer.
* Read miss on a line listed in the failed-write table: error answer.
* Read miss with a merge candidate (``merge_valid``): merge when the candidate
  will hold every needed sector that is not fresh in the array
  (``merge_sectors``), or, for a no-allocate entry not yet issued, add the
  missing sectors with ``add_fetch``. Uncached reads never merge and are never
  merged into (their entries are born closed). Needs a free target slot. A
  no-allocate candidate is passed over when the read needs a sector in the
  line's ``wt_sectors``, because its fill buffer holds data read before those
  bytes. The read then goes to the replay queue on ``WAKE_NAMED`` for
  ``line_entry`` in every region, rather than allocating an entry of its own.
* Read miss otherwise: allocate. Write-back and write-through regions allocate a
  way: the line's own way when present, else a victim chosen by tree-PLRU among
  the unpinned ways, preferring invalid ways. A victim with dirty sectors needs
  a write buffer entry and a victim capture in the same data command. Poisoned
  dirty sectors are dropped and counted. The entry fetches every sector that is
  invalid or clean and not fresh for it. Streaming and uncached regions allocate
  a no-allocate entry: sectors that may be taken from the array (dirty or fresh
  for streaming, dirty for uncached) are copied into the entry's fill buffer
  slot by ``DCMD_NA_COPY`` and the rest is fetched.
* Superseding: while the line has an unfilled allocating entry that is not
  superseded (``writer_valid``), a read that allocates a way sets ``supersede``,
  whether or not that entry's fill has begun and whether or not the line has
  write targets. The new entry also fetches the sectors of that entry
  (``writer_fetch``), dirty ones excepted, and takes the line's
  ``wt_sectors`` as its own. ``DCMD_NA_COPY`` copies into the older entry's fill
  buffer line the valid sectors it does not fetch and every write-target
  sector, so its walk never reads the array. The older entry's beats fill the
  rest of its line. With write targets on the line the command also sets
  ``wt_handover``, and the data unit copies the older entry's write-target mask
  to the new entry (``wt_heir``). The line is present in this case, so the data
  command carries no victim capture. A no-allocate read allocates past such an
  entry and supersedes nothing, unless it needs a sector in the line's
  ``wt_sectors``. It then goes to the replay queue on ``WAKE_NAMED`` for
  ``line_entry``, because those bytes are only in the way.
* The mask copy uses the write port of the mask RAM two cycles after the
  command, so a write that would record write-target bytes (a write target or
  a write allocation) in the T2 cycle right after a handover goes to the replay
  queue on ``WAKE_ORDER`` instead (``handover_busy_r`` in ``bzm_req``).
* Write to sectors that a pending entry will fill, whose read targets will read
  from the array, or that an open no-allocate entry holds as a copy
  (``copied_sectors`` of the lookup): in a write-back region, when an open
  allocating entry of the line fetches every sector the write touches, none of
  them is valid and no read target covers them, the write becomes a write
  target of that entry (its bytes are written into the way at T2 and recorded
  in the write-target mask, and it is answered by the walk). Otherwise it waits
  for the entry (``WAKE_NAMED``), because bytes written into a valid sector
  could be read before a fill that may fail, and a copy would be served to
  reads that merge after the write.
* Write-back write otherwise: a write into valid sectors is performed at T2 and
  answered there. Invalid sectors written whole are validated without a fetch.
  Invalid sectors written in part allocate an entry with the write as its first
  (write) target, when the write touches no valid sector of the line.
* Write-back write that must fetch and also touches a valid sector: it allocates
  the entry with a quiet head target (``quiet`` in the allocation), writes
  nothing and goes to the replay queue on ``WAKE_NAMED`` for that entry. The
  walk passes the quiet target to the data unit without a response. The write
  keeps its data buffer slot, and once the fill is done it passes T2 as a write
  into valid sectors, so its bytes land together or not at all.
* Write-back write that covers part of a poisoned sector: answered with an error
  at T2 with no array or tag write, its data buffer slot freed and its write
  counted as done. A full-sector write still clears the poison.
* Write-through, streaming and uncached writes: a write buffer entry receives the
  bytes and the write is answered at T2. The array is updated where the sector
  is valid. Streaming and uncached writes never allocate.
* Drop: any pending entry of the line (``line_pending``) sends the drop to the
  replay queue on ``WAKE_NAMED`` for ``line_entry``. Waiting only for the
  entries of the named sectors is not enough, because a no-allocate entry
  holds copies of sectors it does not fetch and a later read can merge into
  it. Without a free write buffer
  entry it waits on ``WAKE_WB``. Otherwise the drop always allocates a write
  buffer entry with the drop flag, its id, tag and colour, and the named sectors
  that are dirty and not poisoned as its sectors (none is allowed). Those
  sectors are captured by a ``DCMD_NONE`` command with ``victim``, as for the
  clean walk. One tag write clears the valid, dirty and poison bits of the
  named sectors. The line-valid bit is never cleared, because a lookup in T1
  takes its hit from that bit and the T1 to T2 merge forwards only the other
  fields, so a write in the next cycle would land in a way that no longer
  holds its line. The answer comes from the
  write buffer, not from T2.
* Acquire and release: passed to ``bzm_scope`` on ``t2_fence``; the result says
  whether it was taken or must be replayed on a wake condition.

A request that cannot proceed goes to the replay queue with one wake condition
(``rq_update``). A request from the request port whose line has an earlier
request of its group in the queue, or an earlier queued write of any group, goes
to the queue behind it (``t2_order_block``); a replay ignores this check because
it left the queue only when it was at the head of its order.

A request that finds no free MSHR entry while no request waits in the queue for
one may hold T2 for up to 8 cycles (``HOLD_CYCLES``) instead of joining the
queue, when the request in T1 is a read miss of the same kind. It does not hold
while an acquire or release waits at the head of the port stage or in the S0
skid (``fence_waiting``, from registers), so a hold in progress ends as soon as
the fence reaches the port stage. A hold of full length would keep an acquire
out of S0 for 8 cycles.

The port stage holds up to two accepted requests. Its ready is a flop, set when
the tag clear walk is finished and at most one place is taken after the cycle's
acceptance and departure, so no input reaches ``o_req_ready`` and a request per
cycle passes while S0 takes one per cycle. The stage offers its older request to
S0, or the younger one when that is an ACQUIRE and the older one is not. An
acquire must not wait behind a write short of a data buffer slot, a release short
of release room or a request held back by replays, because its 8-cycle answer is
counted from acceptance. Only acquires pass, since a release that passed a write
of its requester would not count it.

S0 takes the offered request only while the replay queue has room for it and
every request in S0 to T2, the data unit has room for their data commands
(``dcmd_room``), for a write, a write data buffer slot is free, and for a
release, its requester has room for another outstanding release (``rel_room``).
An acquire or release issues no data command, so it needs no ``dcmd_room``
unless it is bad. Room for the data commands runs short while fills keep the
banks busy, and an acquire must not wait for it.
Writes and drops are counted for releases and releases take their colour when
S0 takes them (``wr_accept``, ``rel_accept``). The stage keeps the acceptance order of
writes and releases, so a release still counts exactly the writes of its
requester accepted before it. The clean walk counts writes at acceptance
instead, with the drain generation they carry.

Three places of the replay queue are kept for acquires, one for each of S0, T1
and T2. An acquire that T2 may send back needs a place for itself and for every
request between S0 and T2 (``fence_room``), while any other request, releases
included, also leaves the three places free (``port_room``). Without the
reserve, writes that wait in the queue for their Bs fill it, and an acquire
behind them waits for the Bs too. Releases are kept out of the reserve because
T2 sends a release back while an earlier release of its requester is unanswered
(``WAKE_RELEASE``) or every fence slot is taken (``WAKE_FENCE``), and enough
such releases would fill any number of kept places. T2 sends an acquire back
only while every slot is taken and its wait is not empty, while a scrubber
visit is overdue, or, for a replay, while the acknowledgment queue is full.

An acquire that T2 is sure to take enters S0 without a place. ``bzm_scope``
gives per scope whether its count of unfilled entries of that scope or wider is
zero (``unfilled_zero``), and the acquire in the port stage is sure when, in
the same cycle:

* the count it will wait on is zero (the DIE count when it carries
  ``wait_all`` or is a DIE acquire, else the count of its scope);
* it is a DIE acquire or no scrubber visit is overdue (``scrub_ok``);
* the acknowledgment queue has room for it and every fence in T1 and T2
  (``ack_room``, below);
* neither T1 nor T2 holds a read or a write, replays included.

Only reads and writes allocate entries, and the engine counts an allocation from
the cycle after the T2 decision, so the zero count already holds every
allocation ahead of the acquire and none can follow before its own decision.
A visit never becomes overdue in the slice as built (see Set visits), so
``scrub_ok`` holds up to that decision as well. T2 then acknowledges the acquire
at once, and ``a_sure_acquire_taken`` checks that it is never sent back.

When the acquire lacks ``fence_room`` but would be sure except for reads or
writes in T1 or T2, and the acknowledgment queue is not full, ``acquire_drain``
keeps replays and clean visits out of S0. T1 and T2 then empty, normally in two
cycles, and the acquire enters. Scrubber visits keep their priority. Other
acquires still wait for a place while three acquires wait in the queue. The port
stage computes the same empty-wait term for both of its places, and an acquire
whose wait would be empty leaves ahead of an older acquire whose wait would not
(``o_clear`` of ``bzm_req_port`` gives the term of the request it offers). A bad
acquire is answered through a data command and never sent back, so it needs only
data command room.

An acquire also enters S0 only while the fence engine's acknowledgment queue has
a place for it and for every fence in T1 and T2 (``ack_free``). T2 then never
sends an acquire from the port back for a full acknowledgment queue, which would
make it wait for a free fence slot as well. Each cycle in which the acquire waits
for this place, the response port takes another acknowledgment or is stalled.
The room terms compare the queue's free count and the engine's ``ack_free``
with counts of the requests in T1 and T2, which come from registers, so they add
little depth to the ready of the port stage. The terms of a sure acquire
(``unfilled_zero``, ``scrub_ok`` and the ops in T1 and T2) come from registers
as well.

Set visits (bzm_req_visit)
--------------------------

The epoch scrubber and the clean walk share one kind of pipeline slot, the set
visit. A scrubber visit enters S0 ahead of every request, and a clean visit
enters after a fence at the head of the port stage and ahead of replays and the
rest of the port. A clean visit also waits while ``acquire_drain`` holds.
A visit reads the tags of its set like a lookup, makes no
lookup in the other units and decides in T2, where it holds T2 alone. S0 takes nothing while a visit is in T1, so no
request is in T1 when the visit writes its tags in T2, and the T1 to T2 merge of
``bzm_req`` carries only the request's own write. Lookups further behind see the
visit's write through the pending and forwarding registers of the tag array, as
they see a request's. The T2 tag write is a ``tag_ways_write_t``: one masked write applied to a set
of ways. Requests write one way, visits can write several. When a fill meets a
multi-way write in the fill's way slice, the fill is combined into that way (same
set) or deferred with a one-cycle T2 pause (other set), as for single writes. The
pause gates every T2 command, so it is formed from copies of the way slices and
sets that the pending writes claim, kept apart from the wide registers of the
writes, and a deferred fill is held with its way decoded.

Scrubber:

* ``scrub_count_r`` counts the visits made, modulo 512. The difference between
  G[15:7] and the count is the number of visits owed. One owed visit makes a
  visit due, and two owed visits make it overdue. ``o_scrub_ok`` compares G[15:7]
  with the count and with the count plus one (``scrub_next_r``), so it needs no
  subtraction, and is low while a visit is overdue; ``bzm_scope`` then sends wide
  acquires to the replay queue on ``WAKE_SCRUB``. The due flag that offers the
  visit is registered, one cycle behind G, because the offer reaches
  the ready of the port stage towards S0.
* A visit of set ``scrub_count_r[7:0]`` is offered while one is due and none is in
  the pipeline. In T2 every way whose line is valid, whose scope is wider than
  DIE and whose epoch differs from G gets scope DIE in one tag write.
* A due visit enters S0 at the first cycle S0 is open, so at most the requests in
  the skid, T1 and T2, and one taken while the due flag is registered, are
  ordered before it. The overdue state cannot
  be reached in the slice as built, and the replay it causes is never seen.

Clean walk:

* Trigger. ``bzm_csr`` pulses ``o_region_commit`` with the region index in the
  access phase of a REGION_CTRL write. The walk unit keeps whether that region
  was enabled as write-back, compares it with the new fields one cycle later, and
  compares DEFAULT_POLICY with its value of the cycle before. A trigger is
  visible in ``o_clean_busy`` combinationally, so CTRL.CLEAN_BUSY reads set in
  the setup phase that follows the write. Triggers are ignored until the first
  write is accepted after reset, so programming the region table at start-up
  costs no walk.
* Drain of writes. Every request carries ``drain_gen``, the drain generation at
  acceptance into the port stage, and writes are counted in that cycle. Two counters count the writes of each generation between
  acceptance and their final pass of T2 (a pass that does not requeue). Writes
  of every policy are counted, because the policy comes out of the region lookup
  too late in the acceptance cycle to decide the count. A trigger owes a generation flip, which is
  made once the other generation's count is zero, and the drain ends when the
  count of the generation before the last flip is zero.
* The acceptance, the final pass of T2 and a new write target reach the counters
  and vectors one cycle late, from registers, to keep the request port and the
  T2 decision off them. The drain's zero test includes a registered acceptance
  still to be counted. A late decrement only makes the drain wait a cycle.
* Drain of write targets. A 128-bit vector marks the entries that took a write
  target (allocation or merge of a write). At the end of the write drain it is
  copied, and the walk waits until every copied entry has been freed
  (``entry_freed``).
* Walk. One clean visit is in the pipeline at a time, with a set and a first way.
  T1 picks the first way at or above it whose line has dirty sectors and records
  whether another follows. T2 takes the line the picked way holds by then (the
  request ahead may have replaced it). The region lookup of its tag comes too
  late in T2 to decide a tag write in the same cycle, so the
  first visit of a line only registers its way, tag and whether its policy is
  still write-back, and visits the same way again. When the next visit finds
  the same tag there and the line is no longer write-back, it issues a victim
  capture of the unpoisoned dirty sectors (``DCMD_NONE`` with ``victim``), an
  eviction entry in the write buffer, and a tag write that clears every dirty
  bit of the way.
  Poisoned dirty sectors are dropped and counted as at an eviction. The visit's
  result moves the walk one cycle after its T2, from a register, and the next
  visit is offered from then on.
* Second visit. The visit after a look-up of a way (``pick_r`` equal to
  ``known_pick_r``) always moves the walk past that way, whatever it finds there.
  When the way holds another line by then, the walk passes it without a tag
  write. The line that was looked up has been evicted with its dirty sectors,
  and the line now in the way was allocated after the drain, so its dirty
  sectors, if any, are at write-back addresses. Looking the new line up again
  would let a stream of allocations into the set hold the walk on one way for as
  long as the stream lasts.
* A set therefore takes at most two visits of each of its ways, and a visit
  takes four cycles (S0, T1, T2 and the cycle that moves the walk) when nothing
  holds it. The walk needs at most 4 x 2 x 16 x 256 = 32,768 such cycles, the
  bound given under Leaving write-back in the interface specification.
* A line that needs a write buffer entry when none is free is visited again, and
  ``o_visit_hold`` keeps S0 closed to requests until a visit has taken an entry
  or found the line gone, so write-through traffic cannot starve the walk.
  Fences pass the hold because they take no write buffer entry. Without that an
  acquire accepted into the port stage would wait for a B and miss its 8-cycle
  answer.
* Completion. A 16-bit vector marks the write buffer entries the walk allocated
  and clears them on their B. A second one does the same for the evictions of
  requests, which reach it from a register one cycle after their T2. When the
  walk leaves set 255 it copies the union of the two and waits until every
  copied entry has had its B, and CLEAN_BUSY falls in the cycle after the last
  one. An eviction carries the dirty sectors of its line as the walk would, and
  the line it evicted may have been dirty at an address that left write-back.
  Later evictions are of lines in sets the walk has passed, so they are left
  out. A drop that writes back dirty sectors joins the same vector as an
  eviction. A drop with nothing to write has no B and is left out.
* Walk time. ``a_walk_bounded`` counts the four steps of each visit that the
  bound counts (entering T1, leaving T1, the T2 decision and the cycle that moves
  the walk) and fails at 32,768. Every other cycle of the walk is one the bound
  does not count. Steps of a visit of a restarted walk and steps taken while
  ``clean_short_r`` is set are left out, and the entry into T1 is seen a cycle
  late, which moves no count past the walk's last cycle.
* Restart. A trigger while the walk is busy returns it to the write drain with a
  flip owed and the position at set 0. A clean visit still in the pipeline then
  finishes its own write-back but does not move the walk.

MSHR file (bzm_mshr)
--------------------

Each entry holds the line, way and allocating flag, scope, issue epoch,
merge-closed and superseded bits, fetch and copied sectors, write-target
sectors, issued, started and filled flags, error flag, the fence wait mask and
the head and tail of its target list. An entry that handed its write targets
over by a supersede also keeps a hold bit, its successor's index, a parked bit
and the error of its successor chain. Targets live in a 512-slot table as linked
lists with a free list.

The address CAM compares ``lookup`` with every entry in T1 and makes the picks
for T2 in the same cycle. It forms one result for each command that T2 can give
in that cycle (allocation on the looked-up line or on another line, merge,
close, none), with the fill, beat, issue and free of the cycle applied, and the
late command valids of T2 only choose among them. The chosen result is
registered, so ``o_t2`` leaves registers.

======================================  ==================================================
``mshr_lookup_t`` field                 meaning
======================================  ==================================================
``merge_valid``, ``merge_entry``        an open, unfilled entry of the line whose scope is
                                        at least the request's, the narrowest first
``merge_allocating``, ``merge_issued``  that entry allocates a way, has its read issued
``merge_sectors``                       sectors it will hold (fetched, or copied for a
                                        no-allocate entry)
``alloc_entry_valid``, ``alloc_entry``  an open allocating entry of the line that is not
                                        superseded, for write targets
``line_pending``, ``line_entry``        any valid entry of the line, for ``WAKE_NAMED``
``fill_sectors``                        sectors some unfilled entry of the line fetches,
                                        superseded ones included
``read_sectors``                        sectors of the halves that read targets of
                                        allocating entries that are not superseded will
                                        read from the array
``wt_sectors``                          sectors with write targets on the line
``alloc_pending``, ``alloc_way``        an allocating entry of the line and its way
``pinned_ways``, ``pin_entry``          ways of the set pinned by allocating entries, and
                                        one of them
``writer_valid``, ``writer_entry``      the unfilled allocating entry of the line that is
                                        not superseded
``writer_started``, ``writer_fetch``    it has taken a fill beat (not used by the
                                        decision), and its fetch sectors
======================================  ==================================================

* A line has at most one merge-open entry per scope and at most one writer, so
  these are gathered with an OR. The other picks are trees of two-way selects
  that leave out the entry the walk frees in that cycle, and name it only when
  nothing else qualifies.
* The next free entry is kept in a register, always the lowest free one. It
  takes the allocation fields in every cycle, and only its valid bit waits for
  the T2 decision. An allocation closes every other open entry of its line and
  scope. With ``supersede`` it also marks every unfilled allocating entry of
  the line superseded, at any point of its fill. A superseded entry counts as
  closed, so a read never merges into an entry that no longer writes the array.
  Its write-target sectors stay with it for the conflict checks of later
  writes, and the new entry carries them too, so its fill leaves them dirty.
* A merge is registered and written into its entry and the target table one
  cycle later. The CAM, read issue, tag fill and walk read the entry through
  views that include the registered merge. When the walk reads the slot that the
  registered merge writes in the same cycle, which happens after a merge into a
  single-target entry in its last-beat cycle with the walk idle, the read takes
  the written record from a bypass register.
* ``i_close`` closes every entry of the given scope or wider (``all``: every
  entry). ``i_mark`` sets the slot's bit in the wait mask of every valid,
  unfilled entry of the given scope or wider (``all``: every one).
* New entries enter a read-issue queue. ``o_ar`` leaves registers, loaded from
  the queue head, or from the allocation when the queue is empty, so an entry
  reaches the handshake in the cycle after its allocation. Only sectors that a
  merge adds in the handshake cycle are ORed in after the register.
* ``o_fill_info`` is a combinational look-up of the entry named by ``i_fill``.
  Its ``superseded`` bit includes a supersede of the same cycle, and its
  ``in_fetch`` bit is clear for an error beat of an allocating entry, so such a
  beat leaves the way's bytes alone. The first beat
  taken sets the entry's started flag. The last beat taken fills the entry:
  ``o_tag_fill`` (allocating entries not superseded, also not in that cycle:
  fetched sectors become valid, write-target sectors dirty, those of a write
  target merged in that cycle included, poisoned on error, line scope and epoch
  from the entry) and ``o_fill_done`` are pulsed and the entry joins the walk
  queue, unless it is held.
* An allocation with ``supersede`` and a non-empty ``wt_sectors`` is a handover.
  The superseded writer then sets its hold bit and records the new entry as its
  successor, and every held entry whose successor was that writer takes the new
  entry as its successor. A successor is therefore never held itself. A held
  entry never joins the walk queue. Its last beat sets its parked bit instead,
  and its fill done, tag fill and fence counts are as for any superseded entry.
* The walk queue takes one entry a cycle. A last beat of an entry that is not
  held has priority. In a cycle without a last beat the lowest parked entry
  that is no longer held is pushed and leaves the parked state. Every push is
  compared with the successor index of every held entry, and the matching
  entries drop their hold and store the pushed entry's error as their chain
  error. The compare uses the push before the late T2 allocation is known. A
  handover in the cycle of the writer's own last beat takes the push away from
  the queue, and the same handover moves every entry that the compare released
  on to the new successor, so the release is undone.
* Only a younger entry of the line is ever waited for, and nothing that entry
  needs waits for a held one, so no cycle of waits can form. A held entry keeps
  its way pinned and its target slots until it walks, and needs no other
  resource.
* The walk issues one target a cycle on ``o_walk``, from the array for
  allocating entries that are not superseded and from the fill buffer otherwise.
  The error bit of a read target is the entry's own error, or its chain error
  when a sector of the half it reads is in the entry's write-target mask. The
  error bit of a write target of a superseded entry is its chain error alone,
  because its bytes reach the line only by the successor's fill. Any other
  write target takes the entry's own error.
  The entry is freed (``o_freed``) when its last target is accepted, and its way
  is unpinned then.

Fence engine (bzm_scope)
------------------------

* Each requester has a current colour (``o_colours``, 2 bits), four write
  counters and four error flags, one per colour, and a count of its releases
  that were accepted and are not yet answered. A write accepted at S0
  (``wr_accept``) counts against the current colour, which S0 records in
  ``req.colour``. ``wr_done_t2`` (write-back writes, performed at T2) and
  ``wr_done_b`` (write-through, streaming and uncached writes, on B) count down
  the colour the write carries, and a B error sets that colour's error flag.
* A drop counts against the current colour at S0 like a write, and counts down
  when its answer is taken at the response port (``wr_done_drop``, with the
  error of its own write). Its B, if any, is not reported as ``wr_done_b``.
* The four write events (``wr_accept`` with the current colour, ``wr_done_t2``,
  ``wr_done_b`` and ``wr_done_drop``) are registered and reach the counters one cycle later, so
  no request port or T2 path ends in a counter adder. A count is zero for the
  release tests when it is zero with the registered events applied, which is
  the count the counter will hold next. Releases therefore see every write
  event from the cycle before, as without the register.
* Each registered event is kept in four copies, and each copy is decoded for a
  quarter of the requesters, so no register drives the decoders of all 256
  counters.
* A release takes its colour when it is accepted (``rel_accept``). S0 records
  the current colour in ``req.colour``, the current colour advances by one
  (modulo 4) and the outstanding count goes up. Writes accepted after the release
  count against a later colour and are never counted for it, even when the
  release reaches T2 after them. The count goes down when the release is
  answered.
* A requester may have three releases outstanding. While it has three,
  ``o_rel_room`` is low and the request port holds a fourth release of that
  requester, and replays pass it. No two unanswered releases can then share a
  colour, and the current colour is never one that a release waits on.
* A release at T2 with colour k: if an earlier release of its requester has
  passed T2 and is not yet answered (``o_rel_pending``), replay on
  ``WAKE_RELEASE``. Otherwise, if count k is zero it is acknowledged at once
  with error flag k, which is then cleared. Else it takes a slot and is
  acknowledged when count k reaches zero, with error flag k. No slot: replay on
  ``WAKE_FENCE``. The replay queue orders a release behind its requester's
  queued release, so releases of one requester pass T2, and are answered, in
  acceptance order.
* An acquire at scope S counts the unfilled entries it must wait for (scope S or
  wider, or every entry when the fence carries ``wait_all``, which the port stage
  took from the merge mode at acceptance), drives ``o_close`` and ``o_mark`` in
  the same cycle and advances G for DEVICE and SYSTEM. A count of zero
  acknowledges it at T2 without a slot. The engine never reads the live mode, so
  a mode write between acceptance and T2 cannot turn an acquire that S0 judged
  sure into one that must wait.
* ``o_unfilled_zero[s]`` is set while no entry of scope s or wider is unfilled,
  from the registered counts, for the admission of acquires.
* Each slot counter is decremented by every ``fill_done`` whose wait mask holds
  its bit. A slot reaching zero queues its acknowledgment.
* Acknowledgments leave on ``o_rsp`` ahead of every other response, those of
  T2 and of the slots taking turns while both wait. The engine refuses a fence
  (``WAKE_FENCE``) when its acknowledgment queue could overflow, and gives the
  queue's free places on ``o_ack_free`` for the admission of acquires.

Replay queue and admission (bzm_fair)
-------------------------------------

* 35 slots, each holding a request, its wake condition, its line-order
  predecessors (``ahead_r``) and its age (``older_r``). A replay keeps its slot
  while it passes S0 to T2; ``rq_update`` then frees the slot or re-arms it with
  a new wake condition. New requests that must wait are pushed by ``rq_update``
  with ``replay`` clear.
* ``ahead_r`` is set once at the push, from the queued slots of the same line
  that are of the request's group or are writes, and from its requester's queued
  release. A drop counts as a write here and in ``o_t2_order_block``. A slot
  may replay when its wake condition holds and no slot in its ``ahead_r`` is
  still valid.
* Age gives the service order. A pushed slot and a re-armed slot both become the
  youngest, so a slot that keeps failing T2 with its wake condition true passes
  a waiting slot at most once. Line order does not depend on age, because
  ``ahead_r`` is not changed by a re-arm. The oldest slot that may replay is
  offered on ``o_replay``, and the admission arbiter grants the oldest waiter of
  the chosen group.
* A slot that may replay is taken within RQ_ENTRIES + 1 cycles with
  ``i_replay_ready`` high (36 at full size). In the worst case no offer is
  registered when it becomes ready, and every other slot is older and ready.
* ``rq_update`` is registered and applied to the slots one cycle later, so no
  slot state waits on the T2 decision. ``o_free`` counts the registered update,
  so it still shows a T2 push or release from the next cycle on.
* ``o_t2_order_block`` is registered from ``lookup``. It is set by a valid slot
  of the same line that is of the same group or a write, and the registered
  update and the update of the same cycle are forwarded into it.
* Admission: ``o_alloc_grant`` lets the miss in T2 allocate an entry directly.
  It needs no queued request waiting for an entry, and free entries beyond the
  reservations, and also beyond the outstanding credits when the miss's group
  holds none. The group is taken from ``lookup`` one cycle earlier, which names
  the T2 occupant whenever T2 decides. While requests wait for an entry, each
  free entry that the rule allows is granted to one waiter, which then replays
  holding a reservation; its T2 reports ``alloc`` with ``reserved`` or
  ``resv_drop``.
* A grant takes two cycles. The first registers the next group in rotation that
  has waiters, among the groups with credits when any of them waits, and keeps it
  while there is no room for it. The second grants the oldest waiter of that
  group, if the room is still there. A group without credits that was chosen
  before credits were applied is not granted while a group with credits waits. A
  waiter whose update is still registered already counts for
  ``o_entry_waiters``.
* Reservation returns come late from T2 and are registered, so the reservation
  count and ``committed_r`` (reservations plus credits) are corrected by them one
  cycle later. The two rooms are then one compare each with the free count.

Fairness credits
~~~~~~~~~~~~~~~~

Each group has a signed allocation count of 17 bits, which holds a full period of
allocations and the credits below zero. T2 allocations reach the counts through a
register, so the late allocation valid drives two flops here and no adder. A
credit held by a group is spent by a grant to one of its waiters (the credit
becomes a reservation) or by a direct allocation in T2. A direct use is also
registered and taken off the credits one cycle later. In that cycle the group
counts as credited only when a credit is left beyond the pending one, and the
credit sum still holds the spent credit, so the rule for the other groups is
stricter by one entry for that cycle. A grant and a direct use never meet,
because T2 allocates directly only while no request waits and a new waiter
reaches the slots two cycles after its T2. ``credited_r`` mirrors the credits
that are not zero, so the T2 path reads a few flops per group.

The period end is computed in a pipeline behind the last cycle of the period
(cycle E):

========  ===================================================================
cycle     work
========  ===================================================================
E         credits lapse; the period counter restarts
E+1       counts with E's allocation and the backlog of every group (a popcount
          of its waiters) are captured; counts restart at zero
E+2       largest count of each group of four
E+3       threshold, the largest of the four
E+4       credit of each group: its deficit, capped by its backlog
E+5       credits and their sum applied; each count lowered by its credits
E+6       first cycle the new credits can be used
========  ===================================================================

Each stage is registered, and a valid bit follows the computation down the
pipeline. A period end in cycles E+1 to E+5 clears the valid bits, so credits
are never applied over a later capture. Between the period end and E+5 no group
holds credits. The unit's assertions check the threshold against every
captured count, every credit against its deficit and backlog, the credit sum
and the committed count against their parts, and every grant and direct
allocation against the rule.

Data path (bzm_data)
--------------------

* Four banks, bank b holding sector b of every line, 16 macros each (one per
  way). One access per bank per cycle. Accesses are queued per bank in the order
  they arrive, so accesses to one line keep their T2 order and a victim capture
  always reads the way before a later write of the same data command or any
  later fill.
* Data commands: ``DCMD_READ`` reads the two sectors of the half and answers.
  ``DCMD_WRITE`` reads the write data buffer slot and writes the bytes into the
  way (read-modify-write for partial sectors), into the entry's write-target
  mask, and into a write buffer entry, as its flags say, then answers if ``rsp``
  is set. ``DCMD_NA_COPY`` copies sectors of the way into the entry's fill buffer
  slot. ``DCMD_RESP`` only answers. ``free_wdb`` frees the write data buffer slot
  once read. A victim capture writes the victim's sectors into its write buffer
  entry and signals ``wb_capture``.
* Fill beats: a beat whose sector is not in the fetch mask is dropped. Every
  kept beat writes the entry's fill buffer line, and a beat of an allocating
  entry that is not superseded also writes the array, in the same issue
  cycle. Both writes keep the bytes under the entry's write-target mask. The
  fill buffer has one line slot per MSHR entry, so every R beat always has a
  place and the read channel can never block on slots. A beat waits while a
  copy into the fill buffer is in flight, because the copy takes the same
  write port two cycles after its issue.
* Write-target masks: one 128-bit word per entry in a 1R1W RAM, read as a beat
  is taken and merged at the arrival of each write-target command. A handover
  is registered at the command's arrival, reads the older entry's word in the
  next cycle, when the read channel is held for that cycle, and writes it to
  the new entry one cycle later. A beat of the new entry in that cycle takes
  the word from the forwarding path, and a handover from the new entry in the
  cycle after its own reads the word being written.
* Walk: write targets are answered with ``WRITE_ACK``, read targets with the
  half read from the way or from the fill buffer slot, with the entry's error.
* Responses: fence acknowledgments first, then drop answers from the write
  buffer, then the other sources.

Write buffer and AXI master (bzm_wb, bzm_axi)
---------------------------------------------

The write buffer holds 16 entries, one per AXI write. An eviction holds the
victim's dirty sectors and a write its bytes, in a 1R1W RAM of 64 sectors with
their strobes. The AXI master is built from three modules: ``bzm_axi_read``
parks and issues reads and takes R beats, ``bzm_axi_write`` issues AW and takes
B, and ``bzm_axi`` owns the write buffer's read port, the forward engine and the
fill port.

Writes:

* An entry may send its AW once its data is captured and no older entry of the
  same line is waiting for its B. Of those, the oldest goes first. AWID is the
  entry index and AWUSER its scope. The burst runs from the first to the last
  held sector, with strobes only on held bytes.
* Two matrices keep the order: ``older_r`` holds, for each entry, the entries
  allocated before it, and ``ahead_r`` those of them on the same line. The
  allocation comes from T2 late in the cycle, so it never enters the matrices.
  The rows of free entries are rewritten in every cycle with the valid entries,
  and the same-line row of a new entry is formed from registers in the cycle
  after its allocation (``fresh_r``). In that cycle the new entry sends no AW and
  no read of its line is forwarded. Columns of free entries are cleared.
* The W job is queued when the AW is loaded, because the interconnect may take W
  beats ahead of their AW. The write buffer's read register is the output stage
  of W beats and of forwarded beats, which share it.
* B ends the entry. The entry is freed one cycle later, so a forward that starts
  in the cycle of the B has pinned it by then. A write's B is reported to the
  fence engine. A BRESP error is counted, sets the error status and enters the
  line into the failed-write table, which ``o_t2_fwt_hit`` checks for T2 reads.

Drops:

* A drop entry is allocated like a write, with the drop flag, the requester's
  tag and possibly no sectors. An entry with sectors is captured by the drop's
  victim capture and sends its AW as any entry does. An entry without sectors
  counts as captured at once and sends no AW. It completes, in place of a B, in
  the first cycle it could send an AW, that is once no older entry of its line
  is waiting for its B.
* A completed drop entry offers its answer (WRITE_ACK with the error of its B)
  to the response port, behind fence acknowledgments, and is freed in the cycle
  after the answer is taken. The answer handshake also reports ``wr_done_drop``
  to the fence engine. Entries wait for the response port instead of a queue,
  so answers cannot overflow.
* A drop entry with sectors is not an eviction, so a read of its line waits for
  its B and is never served from it, nor from an older eviction of the line.
* A drop entry without sectors is left out of every read check: the issue
  slot's check, the compare against the newest entry and the parked head's
  check. It only waits for the older entries of its line and writes nothing, so
  a read behind it waits for those entries alone and can still be served from
  an eviction older than the drop. It keeps its place in ``ahead_r``, so later
  writes of the line still send their AW after it completes.

Reads:

* A read from the MSHR file enters one of two issue slots, which take it
  whenever one is free, so ``o_ar_ready`` comes from registers. It is checked in
  that cycle against the write buffer and the failed-write table for its line
  alone, and the slot keeps the result as a flag. In every later cycle the slot
  compares its line with the write buffer entry allocated in the cycle before
  (``o_fresh_line``), the only entry that the first check could not see. The
  oldest slot loads AR when its flag and that compare are clear, and otherwise
  parks. A read also parks behind an earlier read of its line that parks, so
  reads of one line leave in order.
* Parked reads wait in a queue of four. The write buffer checks the head with
  its fetch sectors and registers the result. A live entry of the line with
  sectors to write blocks the head, except when the newest such entry is a
  captured eviction that holds a fetched sector and no live entry of the line
  holds one of the other fetched sectors. The check then names the eviction, the fetched sectors it holds and
  whether sectors are left (``o_park_fwd_sectors``, ``o_park_fwd_part``). The
  head uses the result of the cycle before, together with the same compare
  against the entry allocated in that cycle, and a new head waits one cycle for
  its first result. The entry that the result names for a forward is not freed
  in that cycle, since the forward starts a cycle after the check.
* The forward engine serves the sectors the eviction holds as ordinary fill
  beats. When that is every fetched sector the head leaves the queue. Otherwise
  the head stays with its fetch reduced to the other sectors and its split bit
  set (``o_park_check_split``), and its next check blocks it only while a live
  entry of the line holds one of them, so it normally leaves for AR two cycles
  later, long before the eviction's B. Its AR covers the first to the last of
  those sectors, and R beats of sectors taken from the eviction are accepted
  and dropped by a per-ARID keep mask loaded at the AR handshake, unless they
  carry an error. An error beat is passed on with its sector, so the MSHR file
  fails the whole fill and poisons every fetched sector, the forwarded ones
  included.
* A split head is not marked by a failed write, also when the B arrives in the
  cycle its forward starts. The check that started the forward saw no live
  entry of the line holding a sector left, and a later write to such a sector
  waits in the pipeline for the read's entry, so the B of a write that holds
  bytes the AR reads cannot arrive while the head waits. Its check in split
  mode still blocks it on such an entry, as a guard, and an assertion
  (``a_split_not_blocked``) checks in simulation that the guard never acts.
* Only one entry at a time is split, so a split forward waits while an earlier
  one has beats to come, and a whole forward does not. The fill port clears
  the last flag of whichever part ends first, and the other part's last beat
  completes the fill. The read side marks the R beats of the split entry as
  they arrive, so the fill port needs no compare of entries. Its flags change
  only when a beat is taken, so a beat held on the port keeps its last flag.
* A registered turn bit gives AR to the parked head in the cycle after it was
  free to go and did not, and to the oldest slot otherwise. The AR word loads in
  every cycle the AR register is free, from the source that the turn bit
  selects, and only ``o_arvalid`` waits for the checks. The valid bit, the
  oldest-slot pointer and the turn bit are kept in four copies, each of which
  drives a quarter of the AR word.
* A read takes one cycle more from the MSHR file to AR than with the check in
  the handshake cycle, because the slot sits between them.
* ARID is the MSHR entry, one burst in flight per entry. R beats pass a
  two-register skid buffer and are routed to the fill port with their sector.
  R beats and forwarded beats take turns on the fill port when both wait.

Reads behind a failed write:

* When a write's B is an error, every parked read of its line is marked failed,
  and so is a read of the line in an issue slot. The write is still live in the
  cycle of its B, so no read of its line can leave for AR before it is marked.
  A read that reaches the AXI master later and finds its line in the
  failed-write table (``o_ar_fwt_hit``) parks marked.
* A marked head goes to the forward engine, which sends one error beat with zero
  data for each fetched sector and reads and pins nothing in the write buffer.
  The MSHR file completes the entry as a failed fill: every target gets an error
  and an allocating entry poisons the fetched sectors, so reads of them get an
  error until a full-sector write or the eviction of the line. Such a fill is
  not counted as a read error (``o_fill_failed_write``). Error beats of an
  allocating entry write nothing into the way (see the MSHR file), because
  targets of an earlier entry of the line, filled from an eviction while the
  failing write was outstanding, may still read those sectors.
* A read that the forward engine serves from an eviction keeps its data, even
  when the eviction's B fails afterwards, and a split head still sends its AR.
  A read that waits for a write is marked by an error B of any write of its
  line, including a later write to sectors it does not fetch, and so is a read
  whose forward waits for the open split.
* When the failed-write table is full, a read allocated before the failure that
  reaches the AXI master after the B is issued as usual.

Registers and counters (bzm_csr)
--------------------------------

* APB reads and writes are decoded in the setup phase and registered. A write
  takes effect at the end of its access phase, so the region table, the merge
  mode and the fairness period seen by the other units change in the cycle
  after it. REGION_CTRL copies the staged base and limit with its own fields in
  that one cycle.
* The region block (staging, commit and its read decode) is held in
  ``bzm_region_table``, which the atomic unit's register file instantiates as
  well, so both tables decode and commit alike.
* ``bzm_top`` gathers the counter events into one ``events_t`` record, and the
  register file registers it before every counter, so each counter adds its
  event one cycle late and no counter adder sits behind a unit's late logic.
  The B error is the exception. The AXI write side registers the B, so
  ``wr_error`` arrives one cycle after the B from a register and is counted
  without the second one. A CNT_CTRL clear drops it with the other events of
  the cycle before the access phase.

==================  =========================================================
field               source
==================  =========================================================
``merge``           T2 merge of a read or write target (``bzm_req``)
``alloc``           T2 MSHR allocation with the request's group (``bzm_req``)
``acq_accept``      request port handshake of an ACQUIRE (``bzm_top``)
``acq_answer``      response port handshake of an ACQUIRE_ACK (``bzm_top``)
``rd_beat``         R handshake (``bzm_axi``)
``wr_beat``         W handshake (``bzm_axi``)
``rd_error``        ``fill_done`` with error, not from a failed write (``bzm_mshr``)
``wr_error``        B with error, one cycle after its handshake (``bzm_wb``)
``poison_drop``     T2 eviction of a line with poisoned dirty sectors (``bzm_req``)
``fwt_full``        failed write with the failed-write table full (``bzm_wb``)
==================  =========================================================

* The acquire stall counter adds, in every cycle, the number of acquires that
  were open one cycle earlier. That number is kept in ``acq_open_r`` from the two
  handshake events and is not cleared by CNT_CTRL.
* The byte counters count beats. The low 32 bits of the beat count and the rest
  are added in separate cycles with a registered carry, and a read adds a carry
  still pending.
