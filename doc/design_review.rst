Design review
=============

The plan was reviewed before the design and again during it, and later changes
of the architecture had reviews of their own, each in a section below.
Reviewers worked concrete cases through it (requests that meet on one line,
full queues, errors and resets in mid-operation) and recomputed its budgets. Each finding below was
checked, the plan was changed where the case held, and each row names the test
or run that covers it. Tests are top-level tests of ``make test`` unless named
otherwise. Protocol model runs are listed in the protocol model notes, and
the routine ones run in ``make model``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - A die read allocates entry E1 on a line, a device acquire follows, and a
       device read allocates E2 on the same way. E2 fills first, then E1's late
       fill overwrites the newer data while E2's targets are walked: a stale
       device read after an acknowledged acquire.
     - high
     - A new allocating entry takes over the array writes of the older pending
       entries of its line and marks them superseded at T2. A superseded entry
       writes nothing to the array and answers from its fill buffer line.
     - ``late_fill_after_acquire``, which also reads the line again after the
       older fill has returned; ``dirty_sector_other_scope``,
       ``superseded_mid_fill``, unit test of the MSHR file
       (``make unit-mshr``); protocol model counterexamples M1 and M7
   * - 2
     - At saturation a held miss keeps T2 for 8 cycles while freed entries are
       reserved for queued waiters that cannot pass it, so entries stay idle and
       use case 1 misses 90%.
     - high
     - The hold applies only while no queued request waits for an entry and
       the request behind is the same kind of miss.
     - ``uc1_stream_bw`` (``make uc1``), ``held_miss_takes_freed_entry``
   * - 3
     - Freshness kept per line only: a die fill of sectors 0-1 and a device
       fill of 2-3 leave the line at die scope, so device reads refetch for
       ever.
     - high
     - An allocating entry fetches every invalid or stale clean sector and
       takes the wider scope of a fresh line, so every fill leaves the line
       uniformly fresh.
     - ``line_freshness_sectors``, ``uc3_hot_merge``, ``rand_mixed``
   * - 4
     - Epoch buckets alias: a long die fill blocks a device acquire from
       advancing, or a filtered alias check loses an older entry.
     - high
     - Per-fence counters with a 16-bit wait mask in each entry, set at the
       fence's T2 and cleared by the fill.
     - ``acquire_stream_long_fill``, ``uc2_acquire_latency``,
       ``acquire_at_fill_return``, ``acquire_around_fill_return``, unit test of
       the fence engine (``make unit-scope``)
   * - 5
     - The epoch scrubber's sweep equals the compare range with no slack and
       lowest priority, so one late visit lets an old line compare fresh.
     - high
     - Freshness is an equality compare with the epoch; the scrubber demotes
       every line whose epoch differs once per 2^15 acquires, takes S0 first
       when due, and holds wide acquires while a visit is overdue.
     - ``scrub_epoch_wrap``, ``scrub_under_full_rate``, ``epoch_wrap_stale``
   * - 6
     - A fill of one sector returns SLVERR on a line with acknowledged dirty
       sectors; the poisoned line is dropped at eviction and a later read
       returns old memory data without error.
     - high
     - Poison per sector; unpoisoned dirty sectors are written back; a
       full-sector write clears poison.
     - ``poison_dirty_sectors``, ``err_poison_drop``, ``err_fill_slverr16``
   * - 7
     - A region goes from write-back to uncached under traffic; an uncached
       read spans a dirty and a clean sector and the fill buffer has no data
       for the dirty one.
     - high
     - A no-allocate miss on a present line copies the sectors it may take
       from the array into its fill buffer line at T2 and fetches the rest.
     - ``uc_read_dirty_span``, ``stream_read_dirty_span``
   * - 8
     - A BRESP error on an eviction or write-through loses the line, and a
       later read returns old memory data with OKAY.
     - medium
     - A 16-line failed-write table; a read that misses on a listed line gets
       an error until software clears the table.
     - ``err_bresp``, ``err_fwt_full`` (write-through and uncached),
       ``err_bresp_eviction`` (eviction)
   * - 9
     - A device acquire with only die fills pending is delayed past 8 cycles by
       a held miss, busy fence slots or replays entering S0 first.
     - high
     - An acquire with an empty wait is answered at T2 without a slot, fences
       at the head of the port enter S0 ahead of replays, and the hold gives
       way to anything but the same kind of miss. Since the port stage was
       added, an acquire in it also leaves ahead of an earlier request that is
       not an acquire.
     - ``uc2_acquire_latency``, ``acquire_stream_long_fill``,
       ``acquire_past_held_miss``, ``acquire_passes_staged_release``
   * - 10
     - Device reads of the two halves of a line allocate two entries for the
       same line, scope and epoch.
     - medium
     - Allocating entries fetch the whole stale part of the line in one burst;
       sector fetches are kept for no-allocate entries.
     - ``uc3_hot_merge``
   * - 11
     - A write to a sector that a pending entry's read target will read from
       the array reaches the array first, so the walk returns a younger write.
     - high
     - A write also waits for pending entries whose read targets read its
       sector from the array.
     - ``read_then_own_write``, ``partial_write_on_fill``, ``write_at_fill_end``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - Requesters of several groups poll an uncached flag with overlapping
       reads, each with its own entry. A write to the flag waits for the
       pending fill, a newer poll covers the sector again, and the write starves.
       The protocol models show the same on a write-through line when polls
       alternate scopes.
     - high
     - While a write waits in the replay queue, a later read or write of its
       line from any group waits behind it, neither merging nor allocating.
     - ``polled_flag_uc``, ``polled_flag_wt``; protocol model
       counterexamples M4 and M5
   * - S2
     - A write-back region with dirty sectors is changed to write-through; a
       device read after a device acquire hits a dirty sector older than a
       remote write, and the eviction later overwrites that remote write.
     - high
     - A clean walk drains the writes that captured the old policy, writes
       back and cleans every dirty line whose policy is no longer write-back,
       and clears CTRL.CLEAN_BUSY after the last B.
     - ``wb_to_wt_remote_write``, ``clean_walk_status``,
       ``clean_walk_under_traffic``, ``uc6_wb_exit_remote``; protocol model
       counterexample M6
   * - S3
     - With 16 fill buffer slots, slots held by bursts whose first beats have
       arrived block a beat of another burst, and with legal read interleaving
       the read channel hangs.
     - high
     - The fill buffer has one line per MSHR entry (128 lines), so every R beat
       has a place.
     - ``interleaved_fill_beats``, ``rand_interleave``
   * - S4
     - A die read allocates E0 and a device read supersedes it with E1. A
       write-back write from requester r joins E1 as a write target. A die read
       from r of the written sector merges into the open E0 and is answered
       from E0's fill buffer line, without r's earlier write.
     - high
     - A superseded entry counts as closed and takes no merges, so the read
       merges into E1 or allocates.
     - ``read_merges_past_superseded``, unit test of the MSHR file
   * - S5
     - An allocating entry has written its first beats into the array when a
       newer entry supersedes it. Its remaining beats go to its fill buffer
       line, and its walk answers the earlier sectors from that line, which
       never received them.
     - high
     - Every beat of an allocating entry is written into its fill buffer line
       as well as into the way, so the entry can be superseded at any point of
       its fill and the read allocates at once. A beat in the cycle of the
       supersede counts after it and goes to the fill buffer line alone. The
       first fix made the read wait for the older fill.
     - protocol model counterexample P4; ``superseded_mid_fill``, which
       sweeps the read from 6 cycles before to 8 cycles after the first beat
   * - S6
     - A write-back line with one acknowledged dirty sector is evicted, and
       its write waits for B. A read of the line parks behind the write, and
       the B returns SLVERR. The B releases the read, which fetches old memory
       data with OKAY and leaves the line valid, so later reads hit it without
       consulting the failed-write table.
     - high
     - A read that waits for a write whose B fails, or that reaches issue
       while its line is in the failed-write table, is answered by the AXI
       master with error beats instead of an AR. The entry completes as a
       failed fill: every target gets an error and an allocating entry
       poisons the sectors it was to fetch.
     - ``read_waits_on_failed_write``, ``evicted_line_reads_fail``,
       ``queued_read_after_failed_write``, ``forwarded_read_failed_write``

Review of the sector drop
-------------------------

The drop (op 4) was reviewed as a plan, before its RTL. Each row is settled in
the interface specification, section "Drops" and "Where requests meet".

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - A read R1 allocates entry E, which fetches the line's invalid sectors
       and will read a valid dirty sector from the array at its walk. A drop of
       that sector waits for no entry, because none fetches it. A later read
       supersedes E, and R1 is answered from E's fill buffer line, which never
       received the dropped sector. The same holds for write-target sectors.
     - high
     - A drop waits while any MSHR entry of its line is pending, which covers
       fetches, read targets, write targets, superseded entries and
       no-allocate entries that copied a sector.
     - ``drop_waits_read_target``; assertion ``bzm_req_decide.a_drop_alone``
       in every run; message model runs of ``make model``
   * - D2
     - A drop that took its effect at its first T2 and only delayed its answer
       would find a sector still invalid while a fill with a write target is
       pending. The fill then leaves the sector valid and dirty after the
       answer, and its later eviction overwrites memory that far atomics have
       changed.
     - high
     - The drop's point of order is the T2 pass at which no entry of its line
       is pending. Before it the drop waits in the replay queue with no
       effect, and only the wait for B follows it.
     - assertion ``bzm_req_decide.a_drop_alone``; ``rand_drop``
   * - D3
     - A drop writes back a dirty sector at an address that has left
       write-back, so the clean walk finds nothing there. CLEAN_BUSY could fall
       while the drop's write still waits for its B, and the stale sector would
       then overwrite a remote agent's write.
     - medium
     - A drop's write-back is recorded with the evictions of requests, and the
       walk's completion waits for its B.
     - ``drop_in_clean_walk``
   * - D4
     - A dirty sector can also be poisoned. Written back by a drop, it would
       take a write answered with error to memory.
     - medium
     - A poisoned dirty sector is dropped without a write and counted as at an
       eviction.
     - ``drop_poisoned_sector``
   * - D5
     - The drop's answer when its own write gets SLVERR was unspecified, so a
       requester could go on to far atomics on memory that lacks the bytes.
     - medium
     - The drop is answered with error, and the requester's next release also
       reports it. Errors of earlier writes of the line are not reported to the
       drop.
     - ``drop_write_error``

Review of superseding at any point of the fill
----------------------------------------------

This review worked through the rule that a read supersedes an older allocating
entry at any point of its fill, also when the line has write targets. In each
case below a partial write-back write W allocates O, and a DEVICE read of the
line supersedes O with N and takes over W's write-target mask. The first three
findings share one cause: W was answered at O's completion, while its bytes
became valid and dirty in the line only at N's completion.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - O's fill ends while N is held, and W is answered. The region then leaves
       write-back. The drain waits only for entries that took a write as a
       write target, so it ends when O is freed, and the clean walk passes the
       line while W's sector is not dirty. N's fill then makes the sector dirty
       in a region that is no longer write-back. After a remote write and an
       acquire a read returns W's stale sector, and an eviction writes it over
       the remote bytes.
     - high
     - An entry that handed its write targets over walks only after the
       entry that carries them into the line has taken its last beat. When
       that entry is superseded in turn, the waiting entries move on to the
       newest one. O therefore stays allocated until N's fill has made W's
       sector dirty, and the drain, which waits for O, covers N's fill as well.
     - ``supersede_wt_region_change``
   * - R2
     - As R1, but after W's answer the writer reads its bytes as uncached. The
       read allocates past N, fetches the still invalid sector from memory and
       returns the data from before W.
     - high
     - The fix of R1. W is answered only when the line holds its bytes as a
       valid, dirty sector, so a read accepted after the answer finds them.
       A read of W's own group accepted before the answer must see W as well,
       so a read that does not allocate now waits while an entry of its line
       holds write targets in a sector it needs. Without that wait the same
       stale read was possible with no supersede at all, from a write target
       still pending when the region changed.
     - ``supersede_wt_uncached_read``
   * - R3
     - N's fill returns SLVERR. W was answered OKAY by O, yet N's completion
       poisons W's sector, and the poisoned dirty sector is dropped at
       eviction, so an acknowledged write is lost.
     - medium
     - A handed-over write target takes the error of O or of the entry that
       carries its bytes into the line, which the held entry stores when that
       entry's fill ends. W now receives the error together with the poison.
       Read targets of O keep O's status, because their data comes from O's
       fill.
     - ``supersede_wt_fill_error``
   * - R4
     - ``superseded_mid_fill`` checks the rule before this change (a read waits
       for a started fill) and fails, while its data checks pass.
     - low
     - The test was brought to the present rule: the read must supersede the
       started fill at every offset from 6 cycles before to 8 after its first
       beat and be answered while the older fill is stopped.
     - ``superseded_mid_fill``

The review also left an open question. With SLVERR on O's fill, W was
answered with an error although N carries its bytes into the line, which later
reads returned without error. We have since settled that a write's answer must
agree with its effect. A handed-over write target now takes the status of the
fill that carries its bytes alone, so W is answered OKAY in this case, and with
an error when N's fill fails, in which case its sectors are poisoned. A read
target of O whose half holds write-target bytes takes N's error as well,
because its data holds W's bytes. ``supersede_wt_fill_error`` and
``supersede_wt_answer_follows_fill`` run both cases, and the scoreboard checks
in every run that no read returns the bytes of a write answered with an error.

The protocol model gained the hold as its ``WT_HOLD`` switch and an invariant
that every acknowledged write is in the way, the write buffer or memory at
every step. Errors are outside the model.

Review of the write answer rule
-------------------------------

A further review worked through the rule that a write's answer agrees with its
effect, against the RTL of the time.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - W1
     - Sector 1 of a line is valid and dirty. A partial write W0 of sector 0
       allocates an entry whose fill will return SLVERR. A write W of bytes 16
       to 47 joins that entry as a write target, and its bytes in sector 1 are
       written and made dirty at T2. A read of sector 1 returns them, W is
       answered with an error when the fill fails, and its bytes stay in the
       line and reach memory at eviction.
     - high
     - A write joins a pending entry as a write target only when the entry
       fetches every sector the write touches and none of them is valid.
       Otherwise it waits for the fill. The same rule keeps a write target out
       of a valid sector that a wider-scope entry fetches again, which hits
       could read before the fill.
     - ``write_target_spans_valid_sector``, ``rand_errors`` seed 8
   * - W2
     - A fill fails and poisons sector 0. A partial write of sector 0 is
       answered OKAY, a read of its bytes gets an error, and an eviction drops
       them, so a write told that it succeeded is never seen.
     - medium
     - A write-back write that covers part of a poisoned sector is answered
       with an error at T2 and writes no byte in any sector. Only a
       whole-sector write clears the poison. The scoreboard allows the error
       on a line whose fill failed and holds every write answered OKAY to
       later reads.
     - ``write_into_poisoned_sector``, ``poison_dirty_sectors``,
       ``err_poison_drop``
   * - W3
     - Sector 0 of a line is valid and dirty. A write of bytes 0 to 7 and 32
       to 39 must fetch sector 1, so it allocates an entry and writes sector
       0 at T2. The fill returns SLVERR, the write is answered with an error,
       and reads of sector 0 return its bytes.
     - high
     - Such a write allocates the entry with a quiet head target that gets
       no answer, writes nothing, and waits in the replay queue for that
       entry. It keeps its write data slot, and once the line holds every
       sector it touches it is performed in one T2 pass like a write hit, or
       answered with an error under W2 when the fill poisoned a sector it
       covers in part.
     - ``write_error_on_valid_sector``

Review of the request port stage
--------------------------------

A later review worked the request port stage, the set visits that share S0 with
it and the APB interface through cases against the interface specification. It
also worked the clean walk bound through way replacement, restarts and the wait
for a write buffer entry, and found no fault there.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - Q1
     - Since the port stage was added, an acquire is accepted while S0 is
       closed to it. With every write buffer entry held by write-through
       writes whose B memory holds back, a region leaves write-back and the
       walk's visit of a dirty line holds S0 for a free entry. A DIE acquire
       with an empty wait is accepted into the stage and answered 308 cycles
       later. Without a hold, a clean visit, a scrubber visit made due by a
       wide acquire ahead and the next clean visit enter S0 first, and the
       acquire is answered 11 cycles after its acceptance.
     - high
     - A fence at the head of the port stage passes the walk's hold, which
       only has to keep writes off the write buffer, and enters S0 ahead of a
       clean visit. A due scrubber visit still goes first, so at most one
       visit delays the acquire. A stream of nothing but fences now delays the
       walk for as long as it lasts, which the walk bound does not count.
     - ``port_acquire_in_visit_hold``, ``port_acquire_scrub_and_clean_visit``,
       ``acquire_in_visit_hold``, ``acquire_during_walk``
   * - Q2
     - An APB access whose setup phase falls in reset has its access phase
       held by PREADY from cycle 0 to cycle 1. The assertion that every access
       phase follows a setup phase fails in cycle 1, although the slice
       completes the access as specified.
     - low
     - The assertion also accepts an access phase that goes on, with the same
       address and direction, from one that PREADY held.
     - ``apb_setup_in_reset``

Review of the replay service order
----------------------------------

The same review read the planned change of the replay queue's service order,
in which a slot that T2 sends back becomes the youngest.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - O1
     - If the order rules read the age that a re-arm changes, a write of one
       group and line that T2 sends back becomes younger than a later read of
       the same group and line, and the read passes it. In the same way one
       requester's second release would pass its first.
     - medium
     - The line, group and release order come from each slot's predecessors
       (``ahead_r``), which are set once at the push and never changed by a
       re-arm. Only the service order among slots that may replay uses the
       age, and ``a_age_order`` checks it.
     - ``make unit-fair``, cases "write then read of one line and group" and
       "two releases of one requester"; both fail on a copy that reads order
       from the age

Review of the two-stage read issue
----------------------------------

A review read the two-stage read issue (``bzm_axi_read``, ``bzm_wb``, their
connections in ``bzm_top``) with the ordering rules of the interface
specification. No fault was found in the seventeen cases it worked cycle by
cycle, among them a write or error B of the read's line between the two stages,
a clear of the failed-write table in the push cycle, full issue slots, a full
parked queue (by reading only) and a full buffer, the turn bit, a head change
with a forward, reset in mid-issue and the AW order per line. Both findings
concern the notes and the scope of the proofs.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - I1
     - The microarchitecture notes gave the cost of the extra issue cycle to use
       case 1 as under one percent of its read bandwidth, with no make target.
       The only recorded run spans three timing changes.
     - low
     - The microarchitecture notes give only the extra cycle. ``make uc1``
       gave 0.950 on the tree before the three changes and 0.941 after them
       together. The read issue alone was not measured.
     - ``make uc1``
   * - I2
     - The timing notes tied the unchanged ordering rules to ``wb_order``, which
       proves only that no fill overtakes the write-back of its line.
     - low
     - The timing notes name the rule that ``wb_order`` proves and give the
       others to ``wb_issue``, which proves the failed-write rules, the forward
       from eviction data and the order of reads and writes of one line. The
       fill of a victim's way after its capture is named as outside both.
     - ``make formal-wb_order formal-wb_issue``, and the concurrent
       assertions listed with ``wb_issue`` in the verification notes

Review of read-after-evict forwarding and the fence places
-----------------------------------------------------------

A fresh review read two planned changes against the requirements, the interface
specification and the unit notes, before their RTL: the forward of a read from
a partly dirty eviction, whose other sectors are read from memory at once, and
the replay queue places kept for fences so that an acquire with an empty wait
is never held behind writes that wait for their B. It worked each case cycle by
cycle where it mattered. For the forward it found no case of wrong data among
two reads of one line, superseding, drops, clean-walk write-backs, a B before,
in or after the forward, an entry freed one cycle after its B, two forwards
from one eviction, full queues and reset. For the fence places it found no
fault in the scrubber visit, the clean walk's hold, the replay service bound
or the fairness credits.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - F1
     - A kept place is taken by a fence that T2 sends back. With the AXI slave
       holding BVALID low, a requester's second release waits on its first
       and goes back to the replay queue, and so do more releases, until the
       kept places are gone. A DEVICE acquire with an empty wait then waits
       for a B, as in the case the kept places were made for.
     - high
     - Releases need the same room as reads and writes, so only acquires use
       the three kept places. When every fence slot holds a release waiting
       for its B and acquires that wait on a pending fill are sent back into
       the kept places, an acquire with an empty wait enters S0 without a
       place (review of acquire admission without a place).
     - ``fence_room_sent_back``, ``fence_room_walk_releases``,
       ``acquire_behind_queued_releases``, ``fence_room_acquires_sent_back``,
       ``acquire_fences_queue_full``
   * - F2
     - With one kept place only one fence can be between S0 and T2, so three
       acquires accepted back to back behind a full queue are answered 9
       cycles after acceptance.
     - high
     - Three places are kept, one for each of S0, T1 and T2.
     - ``fence_room_write_queue``, ``acquire_replay_full`` (44 to 50 writes)
   * - F3
     - A miss short of a free entry holds T2 for up to eight cycles, and an
       acquire accepted meanwhile enters S0 only after it, 12 cycles after
       acceptance.
     - high
     - Not a fault of the RTL: the hold already ends while a fence waits at
       the head of the port stage. A copy without that term gave 12 and 13
       cycles. Acquires and releases now also enter S0 without data command
       room, which they do not use. By reasoning, not simulated: the end of
       such a hold followed by a due scrubber visit, or a tag write pause on
       top of a clean and a scrubber visit, gives 9 cycles. Listed in the
       known issues.
     - ``fence_room_entry_hold``, ``acquire_entries_full``
   * - F4
     - A clean visit and a due scrubber visit ahead of an acquire put its
       answer at exactly 8 cycles, so any further delay breaks the bound.
     - none
     - No fix needed; the new admission terms add no cycle while a place and
       an acknowledgment place are free.
     - ``port_acquire_scrub_and_clean_visit``
   * - F5
     - "While the response port is free" does not say how acknowledgments of
       other fences count. Sixteen slot acknowledgments and an acquire
       answered at T2 complete in one cycle, and the last may leave 16 cycles
       later with ``i_rsp_ready`` high.
     - medium
     - The specification does not count cycles in which ``i_rsp_ready`` is
       low or another ACQUIRE_ACK or RELEASE_ACK is taken. An acquire from the
       port enters S0 only while the acknowledgment queue has a place for it
       and for the fences in T1 and T2.
     - ``fence_room_ack_order``
   * - E1
     - A read forwarded in part drops the R beats of the sectors taken from
       the eviction. An SLVERR on such a beat would be lost and the fill
       answered OKAY.
     - medium
     - Not a fault of the RTL: a beat with an error is passed on, so the whole
       fill fails and the forwarded sectors are poisoned too. The
       specification's error table and forwarding rule now say so.
     - ``evict_forward_drop_error``, which fails on a copy that drops error
       beats too
   * - E2
     - The planned rule spoke of the newest write issued before the read was
       queued, while the check looks at the writes live when it is made and
       every B error of the line marks the parked reads. Five cases (a second
       split waiting for the first, an older write's B error before the
       forward, a newer live write) end differently from the rule's wording.
     - medium
     - No wrong data in any case. The rule is stated by the writes that wait
       for their B at the check: a read waiting behind writes of its line
       fails on any B error of the line until its forward starts, and from
       then on keeps the evicted data and issues its downstream read
       whatever the failed-write table holds. ``a_split_not_blocked`` checks
       that a split read is never blocked by a live write.
     - ``evict_forward_partial``, ``evict_forward_two_splits``,
       ``read_after_evict_partial``, ``read_after_evict_missing_sector``
   * - E3
     - The wording says the eviction and the downstream read never touch the
       same bytes, but held sectors inside the burst are read and dropped. The
       invariant that no fill overtakes the write-back of its line is no
       longer kept per line.
     - low
     - The specification and the verification notes state the invariant per
       byte: a downstream read never takes bytes that an earlier write of its
       line still holds. The notes say what ``wb_order`` proves and that the
       beat drop is outside it.
     - ``make formal-wb_order``, ``evict_forward_partial``
   * - E4
     - The message model has lines of two sectors and no cycles, so it cannot
       reach a held sector inside a burst or the windows of the registered
       check (a B in the cycle the forward starts, the entry freed after its
       B, the one-split wait, the last flag).
     - medium
     - No model was extended. The protocol model notes list what the models
       leave out of the forward and what covers each window instead. No test
       builds a B in the cycle the forward starts; only ``wb_issue`` covers
       it.
     - ``make formal-wb_issue``, the directed tests of E1 to E3
   * - N1
     - A streaming read opens a no-allocate entry behind a write of its line,
       and its requester then writes a sector it fetches. If that write did
       not wait for the entry, the read would return the later write.
     - none
     - Not a fault of the slice, which makes such a write wait for the read's
       entry (Protocol models, rule 7). The review had read the earlier
       wording of that rule.
     - ``own_order_stream_b_held`` and the eight other tests of the read and
       write order of one group

Review of the replay queue size
-------------------------------

The three places kept for acquires first came out of the 32 places of the
replay queue, which cut the writes the slice holds before its port stage fills
from 50 to 47. Behind 47 to 49 held writes an acquire was then accepted only
once a B returned, which at the ports was no better than before the places were
kept. The queue now has 35 places, 32 for port requests and three kept for
acquires, which departs from the 32 entries of the plan's budget table. The
protocol models need no change, because neither models the queue's capacity,
the kept places or the port stage (protocol model notes). A fresh review read
the change against the requirements, the plan, the interface specification and
the unit notes, and ran the regression, the queue's unit testbench, its proof,
lint, elaboration, synthesis and the gate-level runs on it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 30 15

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - RQ1
     - Full-size synthesis of the change misses the clock in the netlist view
       by 15.3 ps at one endpoint, from ``u_mshr.merge_r`` into CAM stage 2,
       with 6 ps left in the layout estimate. No replay queue cell is on the
       path, and the queue's own worst path keeps 97.1 ps.
     - medium
     - Recorded in the timing notes and the known issues with the figures of
       the latest run.
     - ``make synth``
   * - RQ2
     - Figures of the notes still gave 32 places and a service bound of 33.
     - medium
     - Brought to 35 places and 36 cycles.
     - none
   * - RQ3
     - ``acquire_behind_queued_releases`` judged no acquire: its 48 writes and
       the releases behind them filled the port stage, so every acquire was
       taken after the holds were returned, and the test passed. It had been
       as empty with 45 writes and 29 places.
     - medium
     - The writes leave the releases their places and the port stage a place
       for the acquire, and a round whose acquire is not judged fails.
     - ``acquire_behind_queued_releases``
   * - RQ4
     - Elaboration warns that ``granted_r[update_r.slot]`` can read past the
       35 slots with a 6-bit slot code.
     - low
     - Not changed: the code names no slot only before reset, and an out of
       range read gives 0.
     - ``make elab`` (warning)
   * - RQ5
     - Behind 50 or more held writes the port stage is full, so an acquire is
       taken only once a B frees an entry.
     - low
     - Cannot be mended while ready does not depend on the request. Stated in
       the interface specification, "Replay service", and in the known issues.
     - ``acquire_replay_full`` (50 writes)
   * - RQ6
     - Acquires sent back for a fence slot still take the kept places (F1).
     - high
     - An acquire that T2 is sure to take needs no place (review of acquire
       admission without a place).
     - ``fence_room_acquires_sent_back``, ``acquire_fences_queue_full``,
       ``acquire_wait_sent_back``
   * - RQ7
     - The queue's proof runs at 4 places, a power of two, so it never meets
       slot codes that name no slot. At 5 places the harness's watched slot
       could name one.
     - low
     - The harness assumes the watched slot is a slot. A run at 5 places with
       that assumption proved the service bound.
     - ``make formal`` (``fair_replay``)
   * - RQ8
     - The layout's reduced sizes keep 8 places, a power of two, in flops, so
       the layout never builds a queue of 35 or its two rows of RAM tiles. The
       reset gating of the queue's RAM changes the reduced netlist.
     - info
     - The layout was run again on this RTL (layout notes, "Results").
     - ``make pnr``

Review of acquire admission without a place
--------------------------------------------

An acquire whose wait is empty now enters S0 without a replay queue place when
T2 is sure to take it, the merge mode of an acquire is taken at its acceptance,
and S0 takes no replay while such an acquire waits only for the reads and writes
between S0 and T2 (interface specification, "Replay service" and "Merge modes").
A fresh review read the plan of the change against the requirements, the plan
and the interface specification and unit notes, before its RTL, and worked its
cases cycle by cycle. The pipeline model was extended with the admission and two
invariants before the RTL was merged (protocol model notes, "Acquires admitted
without a queue place").

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - S1
     - If the fence engine took a T2 allocation into its counts two cycles
       late, an acquire judged in the cycle after a read allocated a SYSTEM
       entry would be sure with a count of zero, and T2 would then send it
       back into a full queue.
     - high
     - None needed: the counts take an allocation in the cycle after the T2
       decision, so the judgement in that cycle already sees it. The pipeline
       model checks it, and a copy of the model that judges on the counts of
       the cycle before fails both invariants.
     - ``make model`` (``pipeline``), assertion ``a_sure_acquire_taken``
   * - S2
     - A DIE acquire that waits on a DIE fill and finds no place stays in the
       port stage, and a DEVICE acquire with an empty wait accepted behind it
       waits for the fill (about 330 cycles).
     - high
     - An acquire whose wait would be empty leaves the port stage ahead of an
       earlier acquire whose wait would not. A bad acquire, which T2 answers
       without the fence engine, needs no place.
     - ``acquire_fences_queue_full``, ``acquire_wait_sweep``
   * - S3
     - The rule "whose wait is empty when it is ordered" also covers acquires
       sent back for a slot whose fill ends while they wait, which are then
       ordered with an empty wait long after their acceptance, and an acquire
       whose last fill ends two cycles after its acceptance.
     - medium
     - The rule is stated at the ports: the 8-cycle answer holds when no fill
       the acquire would wait for is pending at its acceptance, or is allocated
       before its answer for a request accepted before it.
     - ``acquire_wait_sweep``, ``acquire_wait_random``
   * - S4
     - If the marking of the entries an acquire waits for kept the live mode,
       a mode write between acceptance and T2 would leave it unanswered or
       answer it early.
     - medium
     - The count, the close and the mark all take the mode captured at
       acceptance.
     - ``acquire_mode_at_acceptance``, ``acquire_mode_boundary``,
       ``acquire_mode_accepted_before``, ``rand_acquire_mode``
   * - S5
     - The admission reads fence engine state in S0 and relies on it at T2,
       which the pipeline model did not cover.
     - medium
     - The pipeline model has the admission, the drain and the invariants
       that a sure acquire is never sent back and is answered at its T2.
     - ``make model`` (``pipeline``)
   * - S6
     - A T2 hold that ends with a read in the S0 skid makes the drain take
       three cycles, and the acquire is answered exactly at the bound.
     - low
     - None: the answer stays within 8 cycles.
     - ``acquire_wait_sweep`` (worst 5 counted cycles)
   * - S7
     - The unit notes' sentence that an upstream request enters S0 only with
       room for every request between S0 and T2 is false for a sure acquire.
     - low
     - The sentence was rewritten, and the assertion follows each sure
       acquire to T2.
     - assertion ``a_sure_acquire_taken``
   * - S8
     - The replay bound's closed cycles, the conservative-mode sentence and
       the captured fields of the port stage needed the new rules.
     - info
     - The documents were brought up to date.
     - none

When both places of the port stage hold acquires that wait for a place, ready is
low, so an acquire with an empty wait offered behind them is accepted only once
one of them leaves. This is listed in the known issues (``acquire_wait_port_full``,
a listed failure).

Protocol model counterexamples
------------------------------

Each counterexample of the protocol models (see the protocol model notes) has a
directed test at the top level.

=====  ===============================================  ======================================
case   what it shows                                    covered by
=====  ===============================================  ======================================
M1     late fill of an older entry after an acquire     ``late_fill_after_acquire``
M2     SYSTEM acquire and a DEVICE read                 ``system_acquire_device_read``
M3     write past an open streaming entry               ``write_closes_stream_entry``
M4     write to a polled uncached flag                  ``polled_flag_uc``
M5     the same starvation on a write-through line      ``polled_flag_wt``
M6     dirty data after leaving write-back              ``wb_to_wt_remote_write``
M7     superseded entry and a dirty sector              ``dirty_sector_other_scope``
M8     failed fill over the data of a filled entry      ``model_case_failed_fill_over_filled``,
                                                        ``model_case_read_error_over_filled``
M9     other sectors read past an older write           ``model_case_read_behind_drop``
P1     epoch advance while a lookup is in T1            no test: the freshness compare is
                                                        made in T2 with the current epoch,
                                                        so the case cannot arise
P2     tag write in the lookup's S0 cycle               ``back_to_back_one_free_way``
P3     fill in the cycle of a fence's T2                ``acquire_at_fill_return``,
                                                        ``acquire_around_fill_return``
P4     entry superseded after its first beat            ``superseded_mid_fill``,
                                                        ``supersede_case_p4``
P5     write targets left behind by the new entry       ``supersede_case_p5``
P6     write-target sector missing from the copy        ``supersede_case_p6``
P7     handed-over write answered before its fill       ``supersede_wt_region_change``,
                                                        ``supersede_wt_uncached_read``
=====  ===============================================  ======================================

In the slice as built, a write-through, streaming or uncached write waits for a
pending no-allocate fill of its sector, so ``write_closes_stream_entry`` passes
without reaching the path of M3; the protocol models' alternative rule (such a
write closes the entry instead of waiting) is not built.

Review of the atomic and reduction unit
---------------------------------------

The plan of the atomic and reduction unit was reviewed before its RTL, against
the requirements and the slice's interface specification. Each fix is stated in
the unit's interface specification, sections "Far atomics", "Release part",
"Release limit", "Holding" and "Relying on the slice". The tests are in the
unit's list of ``make amo-test``.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - A plain write of X=5 from group 3 waits in the slice for a pending fill.
       An atomic on X from another group then makes the unit fetch X under
       ``AMO_OWN_ID``. The fetch joins the fill and returns the old X, and the
       unit later writes old+1 over the plain write. A drop fails in the same
       way: a plain read queued in the slice before the drop installs the value
       from before the far atomic after it. The plan made only the requests
       behind the unit wait, not the unit's own fetch, write and drop.
     - high
     - A fetch, write or drop of the unit waits until every plain request of
       its line that the unit passed earlier has been answered. The unit counts
       passed, unanswered requests per bucket of lines, and the response router
       counts them down.
     - ``amo_review_a1_write``, ``amo_review_a1_drop``
   * - A2
     - An atomic with release semantics sends a RELEASE under the requester's
       id. The router sent every answer not addressed to ``AMO_OWN_ID``
       upstream, so the requester got a stray RELEASE_ACK and the atomic waited
       for ever. The acquire part failed the same way.
     - high
     - The fences the unit sends take tags of its pool, and the router keeps
       what each tag stands for and consumes their answers. Releases are
       counted per id, the unit's own included, and a release whose id has
       three outstanding is held, so the slice's port stage never stalls on a
       fourth.
     - ``amo_review_a2``
   * - A3
     - A DIE ADD leaves X=1 dirty in the buffer of a write-through region. A
       DEVICE ADD on X then goes far, and memory goes from 0 to 1. The buffer's
       later write stores 1 again, so two atomics were answered and memory
       holds 1. A region that leaves write-back with dirty entries fails the
       same way.
     - high
     - Before the first far atomic of a chunk, its buffer entry is written and
       freed. The drop's answer waits for the B of every earlier write of the
       line, the unit's own and the drop's write-back included.
     - ``amo_review_a3``
   * - A4
     - Local DIE reductions update bins of a write-through region, then an EXCH
       with release at DEVICE goes far to a flag. The unit's writes of the bins
       are only in the slice's write buffer (WRITE_ACK), the requester's
       RELEASE does not count them, and the flag reaches memory first. A BRESP
       error on the bins is never reported.
     - high
     - For a release wider than DIE the unit writes its dirty entries, then
       sends a RELEASE at the same scope under ``AMO_OWN_ID`` and waits for it.
       An error of that release goes to the waiting atomic or fence.
     - ``amo_review_a4``, ``amo_review_a4_error``
   * - A5
     - A hot chunk reaches its dirty age limit or meets a plain read. Every
       atomic of the line waited in the hold queue for the WRITE_ACK, 6 to 8
       cycles of slice round trip, which misses the 6-cycle latency target and
       stalls hot reductions.
     - high
     - A write of the unit copies the dirty bytes and clears their bits when
       it is issued, and atomics go on working on the entry meanwhile. Only
       plain requests and the eviction before a far atomic wait for an
       unanswered unit write.
     - ``amo_review_a5``

Each test fails on a copy of the RTL that lacks its fix. These copies are
deliberate test bugs, applied to copies in the build folder and never to the
design, and ``dv/amo/review_copies.sh`` makes them, builds the unit's testbench
on each and runs the finding's tests. An assertion stops the run at once, so
each test is run a second time with assertions counted but not stopping, to show
whether the test's own checks also catch the copy.

The copies and how each test failed on them:

* A1: the unit's fetch, write and drop no longer wait for their bucket's count.
  Both tests stop at the assertion ``a_unit_request_order``. With assertions not
  stopping, the atomic after the plain write returns the value from before it,
  and the DIE read after the far atomic returns the value from before the
  atomic, and the scoreboard fails each.
* A2, first copy: the router sends every answer under a requester's id
  upstream, so the fences' answers are neither consumed nor counted. The
  scoreboard fails ``amo_review_a2`` on the stray RELEASE_ACK.
* A2, second copy: every id always has room for another release. The test
  stops at the assertion ``a_fourth_release``, and without the stop the slice
  port model reports a fourth release of the requester.
* A3, first copy: the far engine drops a chunk without first writing and
  freeing its buffer entry. The scoreboard finds that no order of the atomics
  explains an old value returned.
* A3, second copy, in the slice: a drop with nothing to write back is answered
  without waiting for the B of older writes of its line. The test, run in front
  of the slice, stops at the assertion ``a_drop_answer_order`` of the write
  buffer, and without the stop the scoreboard fails it as in the first copy.
  The wait of a drop for its own write-back was not removed on a copy.
* A4: the release part skips the own release after the flush.
  ``amo_review_a4`` fails because the flag is performed while memory holds an
  old bin, and ``amo_review_a4_error`` because the atomic is answered without
  error.
* A5: a local atomic waits while its entry has an unanswered write.
  ``amo_review_a5`` fails with an atomic that waited 25 cycles, against the
  6-cycle latency target.

Two tests passed on their copies at first and were changed. In
``amo_review_a1_drop`` the far atomic reached memory before the delayed read
took effect, so the read copied the new value. The far latency is now held at
its maximum, so without the wait the read lands between the drop and the
atomic. In ``amo_review_a2`` the three plain releases were at DEVICE scope, so
each waited for the unit's own release in the held slice and none reached it.
They are now at DIE scope, and the test checks that three are outstanding
before the atomic is sent.
