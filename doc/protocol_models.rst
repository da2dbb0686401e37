Protocol models
===============

The scope protocol and the request pipeline are checked with two Murphi models
before the scoped RTL is written. Both run under rumur and are built and run by
``make model`` (``dv/model/run.sh``), outside CI. A model fails on any assertion,
invariant or deadlock, and on a run longer than five minutes.

* ``dv/model/scope_msg.m`` models the protocol at the level of messages: two
  requesters (three in one configuration), two lines of two sectors, three scopes, a remote writer, memory,
  the MSHR entries with their targets, the fence counters, the write buffer and
  the failed-write table.
  A request is accepted and ordered in one step.
* ``dv/model/pipeline.m`` models S0, T1 and T2 cycle by cycle, with the tag of
  one way, the MSHR table, the per-scope counts of unfilled entries, one fence
  slot with its counter and wait masks, and the replay queue as level wake
  conditions. It has exactly the bypasses stated in the microarchitecture:
  changes made while a lookup is in T1 or T2 are forwarded to it. Line 0 is
  write-through and line 1 write-back, with dirty sectors, write targets and
  the eviction of a dirty line. Superseding follows the RTL: a fill of both
  sectors arrives in two beats, every beat goes to the entry's fill buffer
  line and, until the entry is superseded, to the way, and an entry can be
  superseded before, between or after its beats. A superseded entry is closed,
  takes a copy of the sectors it does not fetch and of its write-target
  sectors into its fill buffer line, and hands its write targets to the new
  entry, whose fill keeps them and leaves them dirty. S0 admits an acquire
  from the port without a replay queue place when it is sure, and otherwise
  only when the queue has a place for it, which the model grants or
  withholds freely in each cycle.

The message model also issues drops (``DROPS``) on either line, at either
sector or both. A drop waits in the replay queue while an entry of its line is
valid, then takes a write buffer entry with the named dirty sectors (possibly
none), invalidates the named sectors, and is answered in the step in which
that entry reaches memory, which is ordered behind the older writes of the
line as for any write. It counts for its requester's releases until then.
An entry without sectors still waits for the older writes of its line, but it
is not an outstanding write for reads: they neither wait for it nor count it
as the newest write of the line when they are served from evicted data.

Reads are served from evicted data in the message model (``FORWARD``). When
the newest outstanding write of a line is an eviction or a walk write-back
holding a sector that an entry fetches, the entry takes those sectors from it
in one step. It reads the other sectors from memory in a later step, once no
outstanding write of the line holds one of them, and the eviction may still
be outstanding then. An eviction or walk write-back may fail (``WB_ERRORS``
per run). Memory then keeps its old bytes and the line enters the failed-write
table, which the model never clears. A read that misses on a line in the
table gets an error. An entry that has not taken sectors from evicted data and
reaches issue while its line is in the table completes as a failed fill,
which answers every target with an error and poisons the sectors it fetched.
Poison is a flag per sector: a read of a poisoned sector gets an error, a
write of the whole sector clears it, and evictions, walks and drops leave
poisoned dirty sectors behind. A failed fill writes no data into the line.
The model answers every read of a valid poisoned sector with an error,
whatever its scope, while the slice lets a read at a scope that the sector
cannot serve miss and fetch it again (interface specification, section
"Reads"). The refetch is therefore checked only in simulation.

The forwarding rule is checked only in part by the message model, whose lines
have two sectors and whose steps are whole messages. It leaves out:

* a sector taken from the eviction that lies inside the downstream burst, its
  dropped R beat and an R error on that beat, because the other part of a
  two-sector line is a single sector;
* the registered check of the parked head, with the B of a write in the cycle
  the forward starts, the entry freed a cycle after its B, the compare against
  the entry allocated in the cycle before, the wait of a second forward in
  part while one is open and the choice of the fill's last flag;
* every cycle-level view of it, because the pipeline model serves no read from
  evicted data and has no errors.

These windows are covered instead by the ``wb_order`` and ``wb_issue`` proofs
(verification notes, section "Formal proofs"), which check the forward source,
the failure marks up to the forward's start, the entry kept in the cycle after
the forward starts and the reduced burst against the sectors left, and by the
assertions of ``bzm_wb`` and ``bzm_axi_read`` in every simulation. The dropped
beats, the R error on a dropped beat, the one-split wait and the fill's last
flag are covered only in simulation, by ``evict_forward_partial``,
``evict_forward_drop_error``, ``evict_forward_two_splits`` and
``read_after_evict_missing_sector``. No directed test builds a B in the cycle
a forward starts, which only the proofs cover.

Neither model has the replay queue's capacity, the places it keeps for
acquires or the port stage. A queued request is a phase of the request itself,
so a full queue never holds a request back in the models, and the sizes of the
queue are checked only by the queue's proof and in simulation. The exception
is an acquire at the port that is not sure, which the pipeline model can hold
there for want of a place (section "Acquires admitted without a queue place").

Each model names, at the top of its file, what it leaves out. Rules that the
microarchitecture leaves open are switches (constants) in the model. The
default of each switch is the rule we settled on, and the other value
reproduces a counterexample below. ``make model-run MODEL_ARGS="NAME CONSTANT=VALUE ..."`` builds and runs a variant.

What the models check
---------------------

Both models check the same properties:

* No stale read. Data are modelled as a version number per sector, and each
  read gets a lower bound when it is accepted: the newest write acknowledged
  to any requester, and the data of the remote writer when the requester has
  acquired after the remote release. Every response is checked against it.
* Each target is answered exactly once. A response to a requester that expects
  none, or of the wrong kind, is an assertion failure, and every run must reach
  the state with nothing outstanding.
* At most one merge-open entry per line and scope (open and not yet filled).
* No acquire is acknowledged while an entry of its scope or wider that existed
  when it was ordered is unfilled (a ghost bit per entry, set at the acquire's
  T2 independently of the wait masks). The fence counter always equals the
  number of entries that carry its wait bit.
* No fill overtakes a write of its line. An AR must not be in flight while a
  write of its line that was live at AR issue is unacknowledged, and memory
  never receives a write older than the one it holds.
* Sure acquires (pipeline model). An acquire that entered S0 without needing
  a queue place is never sent back by its T2 decision, and T2 answers it at
  once, without a fence slot.
* Deadlock freedom. Rumur's stuttering check flags any state whose every
  successor is itself, apart from the finished state.
* Bounded overtaking (message model). A read accepted after a write that waits
  for a named entry must not allocate an entry past that write.
* Drops (message model). When a drop is answered, memory holds for each named
  sector at least the newest write acknowledged before the drop was issued,
  and the remote writer's data when it was released before then. Every read
  issued after that answer gets those versions as its lower bound, so a read
  that is served by an old copy fails the stale-read check. A drop is not told
  of a failed earlier write of its line, so the memory bound is not checked
  for a line in the failed-write table.
* Errors (message model). A read answered with an error is exempt from the
  stale-read check, and a write answered with an error does not count as
  acknowledged. Every other read, including one served from a failed eviction,
  must still meet its lower bound.

The remote writer writes the data line in memory and then releases at DEVICE
or SYSTEM scope (both are start states). It writes only lines whose region is
not write-back, and never while a local write of the line is on its way to
memory, because that race has no defined outcome.

Runs
----

The message model has four configurations (``CONFIG``): 1, both lines
write-through; 2, the data line streaming or uncached; 3, the data line
write-back, later changed to write-through; 4, the data line uncached, with
requests to the data line only. ``OPS`` bounds the requests of all
requesters together. ``make model`` runs the rows marked routine, and
``make model-run MODEL_ARGS="..."`` runs any row with the arguments of its first column. Times are wall-clock seconds of exploration on one core of a machine shared with
other jobs, without the 20 seconds or so that each verifier takes to generate and
compile. They vary with the load of the machine by a factor of several, and the
five-minute limit counts wall-clock time, so a routine run near the limit is
repeated on a quiet machine before it counts.

===========================================  =========  ===========  ========  =========================
run (``run.sh`` arguments)                   states     rules fired  time (s)  result
===========================================  =========  ===========  ========  =========================
``scope_msg CONFIG=1`` (routine)             440,869    1,215,229    40        no error
``scope_msg CONFIG=2`` (routine)             996,631    2,644,617    82        no error
``scope_msg CONFIG=3`` (routine)             2,315,023  7,344,542    208       no error
``scope_msg CONFIG=4 NREQ=3`` (routine)      1,235,068  3,564,252    155       no error
``pipeline`` (routine)                       1,620,796  3,987,315    172       no error
``pipeline NREQ=3``                          4,758,904  14,239,001   833       no error, past the limit
``pipeline SUP_CLOSE=0``                     1,730,605  4,283,563    201       no error
``pipeline WAIT_SUP=0 WAIT_WT=0``            1,350,000  2,840,309    300       stopped at the time limit
``scope_msg CONFIG=1 NREQ=3``                1,312,986  4,111,150    168       no error
``scope_msg CONFIG=4 NREQ=3 NA_WAIT=1``      1,807,566  5,896,176    227       no error
``scope_msg CONFIG=4 NREQ=3 WRITE_FIRST=0``  969,717    2,917,743    121       no error
``scope_msg CONFIG=1 OPS=4 CLOSE_SAME=0``    2,940,919  9,066,609    272       no error
``scope_msg CONFIG=1 OPS=4 SUP_UNION=0``     2,940,919  9,066,609    289       no error
``scope_msg CONFIG=1 OPS=4 SUP_ARRAY=0``     3,001,223  9,230,498    276       no error
``scope_msg CONFIG=3 OPS=4 SUP_UNION=0``     3,580,000  10,358,807   300       stopped at the time limit
``pipeline FWD_EPOCH=0 START_PARTIAL=0``     1,052,045  2,381,920    73        no error
``scope_msg CONFIG=3 DROP_WAIT_LINE=0``      1,351,997  4,319,192    118       no error
``scope_msg CONFIG=3 WB_ERRORS=0``           1,718,566  5,413,674    200       no error
===========================================  =========  ===========  ========  =========================

The routine ``scope_msg`` rows and the ``WB_ERRORS=0`` row were run on the
message model of this tree. In the last ``make model``, on a machine shared
with testbench builds, the routine ``scope_msg`` rows gave the same counts and
took 51, 112, 297 and 194 s, and the routine ``pipeline`` row gave the same
counts in 211 s, all five passing. That run shared the machine with a whole
``.ci/run``, so ``scope_msg CONFIG=3`` came within 3 s of the limit. A run before
it, beside a layout run and six testbench builds, stopped ``scope_msg CONFIG=3``
at the 300 s limit.

The routine ``pipeline`` row and the ``NREQ=3`` row were run with
``make model-run`` on the present pipeline model, on a machine shared with
other jobs. The routine row took 186 s in an earlier run beside the ``NREQ=3``
run. Before the S0 admission was added, the routine run explored 1,591,833
states in 155 s on the same machine.
``NREQ=3`` ran with ``MODEL_TIMEOUT=1200``, which raises the limit of
``run.sh``. It found no error, but at 833 s it is past the five-minute limit,
so it is not routine.

The other rows were run on earlier versions of the files and have not
been repeated on these, so their counts are not those of the present models.
Among them, the ``pipeline`` rows below the routine one lack some of the
superseding rules, write-back line 1, the hold of a handed-over write target
(``WT_HOLD``) or the S0 admission of acquires, and the ``scope_msg`` rows lack
forwarding and write-back errors, and all but ``DROP_WAIT_LINE=0`` lack drops
as well.

``DROP_WAIT_LINE=0`` lets a drop wait only for entries that fetch one of its
sectors, will read one from the array for a read target, or hold its
write-target bytes. It finds no error at these bounds. The case that needs the
wait for every entry of the line, a read merging after the drop into a
no-allocate entry that copied the sector, needs a valid sector in a streaming
or uncached region and four requests, which the routine configurations do not
reach, so the slice keeps the wider wait on reasoning alone.

Neither model decides the rule that a handed-over write target takes the
status of the fill that carries its bytes (interface specification, section
"Superseding"). The pipeline model leaves out errors, and in the message model
only a failed write-back fails a fill, while an entry with write targets is
never superseded there. The rule is checked in simulation instead, by
``supersede_wt_answer_follows_fill`` and the scoreboard.

The pipeline model follows the RTL in letting a write join the line's writer
as a write target only when the writer fetches every sector the write touches
and none of them is valid. In the model a write of line 1 touches sector 0
alone and never meets a fill of a valid sector 0, so the routine run explores
the same states with and without that condition. The model therefore does not
exercise the condition, and ``write_target_spans_valid_sector`` covers it in
simulation.

The same holds for the rule that a write-back write which must fetch and also
touches a valid sector lets the fill go first: a write of line 1 that must
fetch touches only the invalid sector 0, so the model never reaches the case.
A partial write into a poisoned sector is answered with an error. Poison is
outside the pipeline model, and the message model writes whole sectors, so
neither reaches it.
``write_error_on_valid_sector`` and ``write_into_poisoned_sector`` cover the
two rules in simulation.

``WAIT_SUP=0 WAIT_WT=0`` tries the relaxation in which a write waits neither for
the fill of a superseded entry nor for the write targets of a filled one. It
stopped undecided at the time limit, so the slice keeps both waits.

The routine runs use three requests in all (``OPS=3``). The message model has
three MSHR entries and two write buffer entries, and the pipeline model two
entries and one write buffer entry.

Counterexamples
---------------

M1 to M9 are reproduced with the message model of this tree, and P4, P5 and
P7 with the present pipeline model. P1 to P3 come from an earlier version of
the pipeline model, without fill beats and the superseding rules, and have not
been run on the present one. The search is breadth first, so each trace is a
shortest one.

P5 and P6 were found before the hold of a handed-over write target
(``WT_HOLD``) and the check of acknowledged writes at every step were added.
P5 now fails that check, in the step in which E0's walk acknowledges the
write, before the stale read below is reached. P6 is no longer reproduced,
and ``SUP_WT_COPY=0`` explores the same 1,620,796 states as the routine run.
E0 now walks only after E1 has filled, and R1 is a target of E1, so neither
requester is free to make E2 while E1 is unfilled. The copy of write-target
sectors is therefore left without a check in the model.

=====  =====================================================  ================================  =========
trace  run (``run.sh`` arguments)                             failed check                      states
=====  =====================================================  ================================  =========
M1     ``scope_msg CONFIG=1 SUPERSEDE=0``                     stale read                        364,525
M2     ``scope_msg CONFIG=1 READ_AT_ACQ=0``                   stale read                        277,768
M3     ``scope_msg CONFIG=2 NA_CLOSE=0``                      stale read                        509,802
M4     ``scope_msg CONFIG=4 NREQ=3 NA_WAIT=1 WRITE_FIRST=0``  bounded overtaking                1,234
M5     ``scope_msg CONFIG=1 NREQ=3 WRITE_FIRST=0``            bounded overtaking                1,912
M6     ``scope_msg CONFIG=3 POLICY_DRAIN=0``                  stale read                        66,178
M7     ``scope_msg CONFIG=3 OPS=4 SUP_ARRAY=0``               target without data               1,066,120
M8     ``scope_msg CONFIG=3 FAIL_ZEROES=1``                   stale read                        1,061,266
M9     ``scope_msg CONFIG=3 FWD_OTHERS=0``                    no fill overtakes a write         162,506
P1     ``pipeline FWD_EPOCH=0``                               stale read                        1,076,774
P2     ``pipeline FWD_S0=0``                                  victim way pinned                 80,463
P3     ``pipeline FWD_FILL=0``                                fence counter against wait masks  79,693
P4     ``pipeline FB_ALL=0``                                  target without data               648,601
P5     ``pipeline SUP_WT=0``                                  acknowledged write not held       418,457
P6     ``pipeline SUP_WT_COPY=0``                             none (not reproduced)             1,620,796
P7     ``pipeline WT_HOLD=0``                                 acknowledged write not held       418,457
=====  =====================================================  ================================  =========

Each trace lists requests at the point where they are ordered. R0 to R2 are
requesters (one per group), E0 and E1 are MSHR entries, and line 0 is the data
line. Versions are 0 for the initial memory contents and 1 for the remote
write.

M1: late fill of an older entry (``SUPERSEDE=0``, design review, first review, row 1)
  R1 reads line 0 sector 1 at DIE and allocates E0, whose AR reads version 0.
  The remote writer writes version 1 and releases at DEVICE. R0 acquires at
  DEVICE (nothing to wait for) and reads sector 1 at DEVICE, which allocates E1.
  E1 fills with version 1, then E0 fills with version 0 over it, and E1's walk
  answers R0 with version 0. Superseding removes it.

M2: a SYSTEM acquire and a DEVICE read (``READ_AT_ACQ=0``)
  R1 reads line 0 sector 1 at DEVICE and allocates E0, whose AR reads version 0.
  The remote writer releases version 1 at DEVICE. R0 acquires at SYSTEM, which
  closes only SYSTEM entries and is answered at once. R0 reads sector 1 at
  DEVICE, merges into the open E0 and gets version 0. The check fails only if a
  SYSTEM acquire is taken to cover DEVICE reads. We settled the rule the other
  way (rule 2) rather than close DEVICE entries on a SYSTEM acquire.

M3: a write passes an open streaming entry (``NA_CLOSE=0``)
  In a streaming region R1 reads line 0 sector 1 at DIE and allocates the
  no-allocate E0, whose AR is issued. R0 writes sector 1 (version 1), which does
  not wait for E0 and is acknowledged. R0 reads sector 1, merges into E0, and
  gets version 0 from E0's memory read, which happened before the write
  reached memory. The write must wait for E0 or close it. The slice makes it
  wait (rule 7), and the message model closes it by default.

M4: a write to a polled uncached flag is passed (``CONFIG=4 NREQ=3 NA_WAIT=1 WRITE_FIRST=0``)
  In an uncached region R1 reads sector 1 and allocates E0. R2 writes sector 1
  and waits for E0. R0 reads sector 1 after the write was accepted and
  allocates E1, so when E0 completes the write waits for E1. With readers
  taking turns this repeats without end. This is row S1 of the design review.

M5: the same starvation on a write-through line (``CONFIG=1 NREQ=3 WRITE_FIRST=0``)
  R1 reads line 0 sector 1 at DIE and allocates E0. R2 writes sector 1 and waits
  for E0. R0 reads sector 1 at DEVICE, cannot merge into the DIE entry, and
  allocates E1 past the write. Reads that alternate scopes keep the write
  waiting, so the write-first rule must hold for every policy.

M6: dirty data after leaving write-back (``CONFIG=3 POLICY_DRAIN=0``)
  In a write-back region R1 writes sector 1 (version 1, dirty). The region is
  changed to write-through and the change takes effect at once. The remote
  writer writes version 2 and releases at DEVICE. R0 acquires at DEVICE and
  reads sector 1 at DEVICE, which hits the dirty sector and returns version 1.
  This is row S2 of the design review.

M7: a superseded entry without the data of a dirty sector (``CONFIG=3 OPS=4 SUP_ARRAY=0``)
  In a write-back region R1 writes sector 1 (dirty). R0 reads sectors 0 and 1
  at DIE and allocates E0, which fetches sector 0 only because the dirty sector
  is fresh. R1 reads sector 0 at DEVICE, cannot merge into the DIE entry, and
  allocates E1, which supersedes E0. E0 fills into the fill buffer, and its
  walk has no data for sector 1. The superseded entry must read the sectors it
  did not fetch from the array (rule 6).

M8: a failed fill over the data of a filled entry (``CONFIG=3 FAIL_ZEROES=1``)
  In a write-back region R1 writes both sectors of line 0 (dirty), and the
  line is evicted while its write-back waits for B. R1 reads sector 1 at DIE
  and allocates E2, which takes both sectors from the eviction and fills, and
  its walk has not yet answered. R0 reads sector 1 at DEVICE, which misses on
  the line filled at DIE and allocates E0 behind the write-back. The
  write-back's B is an error, so E0 completes as a failed fill, and if that
  fill writes its (zero) data into the line, E2's walk answers R1 from it. A
  failed fill must poison its sectors without writing them. The same happens
  with an R error on E0, which the model leaves out.

M9: the other sectors read past an older write (``CONFIG=3 FWD_OTHERS=0``)
  In a write-back region R1 writes both sectors of line 0 (dirty). R0 drops
  sector 1, whose write-back waits for B. The line is evicted with sector 0.
  R1 reads sector 1 and allocates E0, which takes sector 0 from the eviction
  and reads sector 1 from memory while the drop's write of it is outstanding.
  The read of the other sectors must wait for every outstanding write of the
  line that holds one of them.

P1: epoch advance not forwarded (``pipeline FWD_EPOCH=0``)
  The way holds line 0 with sector 0 valid, fresh at DEVICE in epoch 0, and
  sector 1 invalid. The remote writer releases version 1 at DEVICE. R0's DEVICE
  acquire is in T2 (epoch 0 to 1, answered at once) while R1's DIE read of
  sector 1 is in T1, where it compares freshness with epoch 0. In T2 the read
  misses, widens the entry to the line's DEVICE scope, and fetches sector 1
  only, because sector 0 looked fresh. The entry is issued in epoch 1, so after
  the fill the line is fresh at DEVICE in epoch 1 with sector 0 still holding
  version 0. R0 then reads sector 0 at DEVICE, hits, and gets version 0.
  The start state, a clean valid sector next to an invalid one in a line fresh
  at DEVICE, is not reached by the rules as they stand, because every fill
  fetches all invalid sectors and a write-back write that allocates a line
  leaves it at DIE scope. With only reachable start states
  (``FWD_EPOCH=0 START_PARTIAL=0``) no counterexample is found, so the hazard is
  latent. We settle on forwarding the epoch anyway, because the cost is one
  flag per lookup and the invariant would break silently under a later change
  such as sector-sized fetches.

P2: tag write in the lookup's S0 cycle (``pipeline FWD_S0=0``)
  The way is empty. R1's read of line 0 is in T2 and allocates the way (tag
  write) in the cycle in which R0's read of line 1 is in S0 and reads the tag
  RAM, which returns the old, empty, contents. No change is made while R0 is in
  T1 or T2, so nothing is forwarded. In T2 R0 takes the way as free and
  overwrites the tag of line 0 while E0 is pending on it.

P3: a fill in the cycle of a fence's T2 (``pipeline FWD_FILL=0``)
  R1's DIE read allocates E0. R0's DIE acquire reaches T2 in the cycle in which
  E0's fill completes. If the acquire counts E0 from the state at the start of
  the cycle, its counter is 1 but E0 never carries the wait bit, because the
  fill has already passed. The counter invariant fails, and the acquire would
  never be answered.

P4: superseded after its first beat (``pipeline FB_ALL=0``)
  The way is empty. R1 reads line 0 sector 0 at DIE and allocates E0, which
  fetches both sectors. R0 reads sector 1 at DEVICE. E0's first beat (sector 0)
  arrives and is written into the way only. R0 reaches T2, cannot merge into
  the DIE entry, allocates E1 and supersedes E0. E0's last beat goes to its
  fill buffer line, and its walk answers R1 for sector 0 from a fill buffer
  sector that was never written. This is row S5 of the design review. The
  slice writes every beat of an allocating entry into its fill buffer line as
  well, so the read allocates at once. ``SUP_WAIT=1`` makes the read wait for
  E0 instead.

P5: write targets left behind by the new entry (``pipeline SUP_WT=0``)
  The way is empty and line 1 is write-back. R0 writes part of line 1 sector 0,
  which allocates E0 at DIE with the write as its write target, and the write's
  bytes go into the way. R1 reads sector 0 at DEVICE, allocates E1 and
  supersedes E0. E0 fills into its fill buffer line and its walk acknowledges
  R0's write. R0 then reads sector 0 at DIE. E1's fill writes memory's version
  over the write's bytes, and the read hits the newly filled line and returns
  the value from before the acknowledged write. The new entry must take the
  write-target mask of the entries it supersedes, keep those bytes in its
  fill and leave their sectors dirty.

P6: write-target sectors missing from the supersede copy (``pipeline SUP_WT_COPY=0``)
  As in P5, R0's partial write allocates E0 on line 1 and R1's DEVICE read
  supersedes it with E1, which takes E0's write targets. E0 fills and
  acknowledges the write. R0 reads sector 0 at SYSTEM, allocates E2 and
  supersedes E1. Beats never write the write-target bytes of the fill buffer
  line, and the copy for E1 left out its write-target sector, so E1's walk
  answers R1 from a fill buffer sector that was never written. The copy must
  include every write-target sector of the line.

P7: handed-over write target answered before the line holds it (``pipeline WT_HOLD=0``)
  R0's partial write allocates E0 on line 1 with itself as the write target,
  and R1's DEVICE read supersedes E0 with E1, which takes the write-target
  mask. E0's fill arrives first and its walk acknowledges the write. Sector 0
  of the way is still invalid and memory holds the old data, so the
  acknowledged write is nowhere but in E1's pending fill. The superseded entry
  must not walk before the entry that took its write targets has filled.

Claims that the models confirm
------------------------------

Two rules that the microarchitecture states are switched off, one switch each,
and no counterexample is found within the bounds above. Both follow from the
rule that every fill leaves a line uniformly fresh, so an allocating entry
fetches every clean sector of its line.

* A new allocating entry never needs to close an older open entry of its own
  line and scope (``CLOSE_SAME=0``, 2.9 million states). At most one entry per
  line and scope stays open, as the microarchitecture states. No-allocate
  entries still need the explicit close of the streaming rule.
* A superseding entry fetches every sector that the older entries it takes
  over fetch (``SUP_UNION=0`` asserts it). The stated reason, "those are
  invalid or stale", holds for entries that are not yet superseded. An entry
  superseded once has no array writes left, and by the time a third entry is
  made one of its sectors may have become dirty, so the assertion leaves out
  entries that are already superseded. On write-back lines the run stopped at
  the time limit after 3.6 million states without a counterexample, so this
  claim is checked in full only for write-through lines.

Acquires admitted without a queue place
---------------------------------------

An acquire at the port enters S0 without a replay queue place when it is
sure, because T2 will then answer it at once and never send it back. The
pipeline model judges this as the request unit does, on the counts and the
stages at the start of the S0 cycle:

* the count of unfilled entries of the acquire's scope or wider is zero (of
  every scope for a DIE acquire);
* neither T1 nor T2 holds a read or a write, replays included, because only
  those can allocate an entry before the acquire reaches T2.

An allocation decided at T2 in one cycle is in the counts from the next, as in
the fence engine. A SYSTEM acquire that reaches S0 in the cycle after a
replayed SYSTEM read allocated, with T1 and T2 empty, is therefore not sure. A
copy of the model with a probe for that sequence showed that the routine run
reaches it.

An acquire that is not sure needs a place, which the clock rule grants or
withholds freely in each cycle. While the acquire holds the port, no other
read or write passes it. While it holds the port with an empty wait, S0 takes
no replay, so that T1 and T2 drain and it enters sure. Two invariants check
the admission: a sure acquire is never sent back, and it is answered at its
T2 without a fence slot.

The model has no scrubber, no acknowledgment queue and no merge modes, so it
checks neither the terms of the rule for an overdue visit and for
acknowledgment room nor the merge mode that an acquire captures at
acceptance. The queue's capacity, the places kept for acquires and the port
stage stay outside both models.

At the routine bounds the first invariant cannot fail. With two requesters
and one request outstanding each, the fence slot is taken only while the other
requester is a target of an entry that the fence waits for, so no acquire is
ever sent back for the slot. A probe invariant held over the whole routine
run. The second invariant carries the check there, because a sure acquire
whose wait is not empty at T2 would take the free slot. A second probe showed
that the drain never holds a replay back at these bounds either, because that
needs a third requester. With three requesters it was not reached in 600 s of
a probe run, and we expect that it also needs a fourth request, to wake that
requester's replay. Three requesters (``NREQ=3``) do reach acquires that are
sent back, and that run found no error, but it is past the five-minute limit.

To show that the invariants can fail, the judgement was made on the counts of
the cycle before in a copy of the model. This is a deliberate test bug and is
not kept in the tree. The copy fails both invariants:

* Two requesters, 209,111 states, ``a sure acquire is answered at its T2``.
  R1's DIE read of line 0 enters S0 in cycle 1 and allocates E0 at T2 in cycle
  3, while R0's DIE acquire waits at the port for a place. In cycle 4 the
  acquire enters sure on the counts of cycle 3, and at its T2 in cycle 6 it
  takes the fence slot for E0.
* Three requesters, with the invariant on answers at T2 removed, 1,898,254
  states, ``a sure acquire is never sent back``. R1's DIE read enters S0 in cycle 1 and R0's
  DIE acquire in cycle 2. The read allocates E0 in cycle 3, and R0's acquire
  takes the fence slot for it in cycle 4. R2's DIE acquire, held at the port
  in cycle 3, enters sure in cycle 4 on the counts of cycle 3 and is sent back
  at its T2 in cycle 6.

Decisions
---------

The plan leaves these points open or ambiguous, and the models decide them.
Each decision is a rule below.

* Pending, for an acquire, means unfilled. An entry whose last beat is written
  no longer holds an acquire, although its walk goes on.
* Acknowledged, for the visibility rule, means the response has left the slice.
* Superseding marks only unfilled entries. An entry that has filled goes on
  answering from the array, and writes keep waiting for its read targets.
* A superseded entry answers the sectors it fetched from the fill buffer and
  any other sector its targets need from the array (M7). The message model
  reads those sectors from the array at the walk, and a write to such a sector
  waits for the entry. The RTL copies them into the entry's fill buffer line
  when it is superseded instead, so its walk never reads the array and writes
  do not wait for its read targets. The copy is safe only because a superseded
  entry takes no later targets (next point). The pipeline model checks this
  form.
* A superseded entry is closed to merges (design review, row S4). A read that
  merged into it would be answered from its fill buffer line, without the
  bytes of a write target that joined the newer entry or of a write performed
  after the copy.
* Every beat of an allocating entry goes to its fill buffer line as well as to
  the way, so an entry can be superseded whether or not its fill has begun, and
  the read that supersedes it never waits (P4). A beat in the cycle of the
  supersede counts after it and goes to the fill buffer line alone. Beats
  already in the way stay there, in sectors that are still invalid, until the
  new entry's fill overwrites them.
* A read allocates also while its line has write targets. The new entry takes
  over the write-target sectors and byte mask of the entry it supersedes, and
  the copy into the older entry's fill buffer line includes its write-target
  sectors, whose beats never write those bytes (P5, P6).
* A write-target write joins only the newest unfilled, not superseded,
  allocating entry of its line, whether or not that entry is closed.
* A write to a write-through, streaming or uncached region waits for the
  no-allocate entries of its line that fetch or copied one of its sectors
  (rule 7), whatever the requesters and groups of the write and of the reads.
  Whether "a pending entry will fill" includes no-allocate entries is the
  ambiguity behind row S1 of the design review.
* The message model does not encode rule 7 by default. With ``NA_WAIT=0`` and
  ``NA_CLOSE=1`` such a write does not wait, because a no-allocate fill never
  writes the array, and instead closes every open no-allocate entry that covers
  its sectors (M3), so its routine runs check that rule and not the slice's.
  ``NA_WAIT=1`` makes the write wait for every no-allocate entry of its line
  that fetches or copied one of its sectors, open or closed, until the entry
  is freed, which is longer than the slice waits. The model has been run with it only as
  ``scope_msg CONFIG=4 NREQ=3 NA_WAIT=1`` in the table above.
* A queued write blocks later reads of its sectors whatever the region's
  policy, because the starvation also occurs on write-through lines (M5).
* The walk's last array read is ordered ahead of any T2 access in the same
  cycle. The pipeline model orders a cycle as fill completion, walk, T2.
* A fill completing in a fence's T2 cycle is forwarded to it, and the fence
  does not count that entry (P3).
* The acquire epoch is forwarded like a tag change (P1), and so are tag writes
  made while a lookup is in S0 (P2).
* A visibility guarantee from an acquire at A covers reads at A or wider (M2).

Second design review
--------------------

Write to a polled uncached flag (row S1)
  Without the fix the models show the starvation. With three requesters, a
  polling read allocates E0, the write waits for E0, and a newer polling read
  allocates E1 past it (M4). The same happens on a write-through line when the polling
  reads alternate scopes (M5), so the fault is not confined to uncached
  regions. The suggested fix (later reads of the sector wait behind the queued
  write, neither merging nor allocating) removes both counterexamples. We keep
  the fix for every policy. Uncached and streaming writes wait for no-allocate
  entries as well (rule 7), so the fix is also what keeps the uncached flag
  write from starving.

Dirty data left by a write-back region (row S2)
  Without the fix the message model shows it (M6): a dirty sector hits for a
  device read after a device acquire and returns data older than the remote
  write. The eviction of the same sector would later overwrite the remote write in memory.
  The suggested fix (drain requests that captured the old policy, walk the
  region's tags writing back and cleaning dirty sectors, report the change
  complete after the last B) removes it. The model walks one line.

Read merging into a superseded entry (row S4)
  Without the close, a read can merge into the open, superseded DIE entry of
  its line after its requester's write-back write joined the newer entry as a
  write target, and be answered from the old entry's fill buffer line without
  the write. Superseded entries take no merges, so the read merges into the
  newer entry or allocates. The ``SUP_CLOSE=0`` row of the table above comes
  from a version of the pipeline model without write targets, which can show
  only the form in which a write performed after the copy is missed. That form
  needs five requests from three requesters (a DEVICE read, a SYSTEM read that
  supersedes its entry, a write, a SYSTEM acquire that leaves the DEVICE entry
  open, and a DEVICE read), so at the routine bounds the switch explores the
  same states as the default and finds nothing. The switch has not been run on
  the present model, and the case is left to the directed test.

Entry superseded during its fill (row S5)
  An entry whose first beats are already in the array would answer them from a
  fill buffer line that lacks them (P4). Every beat goes to the fill buffer
  line as well, and the read supersedes the entry at once.

Interleaved R beats and the fill buffer (row S3)
  Neither model counts fill buffer slots. Both assume that an R beat is never
  held for a slot, which is true with 128 line slots indexed by MSHR entry, the
  size the design takes.

Rules for the specification
---------------------------

These rules are settled by the models and belong in the interface
specification.

#. An acquire at scope S, ordered at T2, closes every entry of scope S or wider
   (every entry for DIE), advances the acquire epoch for DEVICE and SYSTEM, and
   is answered when every entry of scope S or wider that was unfilled at its T2
   has filled. A filled entry that is still answering its targets does not hold
   the acquire.
#. A remote write released at scope S is visible to a requester's read when the
   requester was answered for an acquire at scope A, with A at least S, that it
   issued after the release, and the read is at scope A or wider. A SYSTEM
   acquire gives no guarantee for DEVICE reads, because open DEVICE entries
   issued before the release stay open (M2).
#. A fill that completes in the cycle of a fence's T2 is seen by the fence as
   filled. The fence neither counts that entry nor sets its wait bit.
#. Every change to the tag of a set, and every advance of the acquire epoch,
   made while a lookup of that set is in S0, T1 or T2, is forwarded to that
   lookup. The T2 decision, the freshness compare and the fetch mask are taken
   from the forwarded state.
#. An entry's issue epoch is the epoch used for the freshness compare that
   decided its fetch mask. A line that a write-back write allocates without a
   fetch takes DIE scope, so a line fresh at DEVICE or wider never has an
   invalid sector.
#. A new allocating entry supersedes only unfilled allocating entries of its
   line and fetches at least every sector they fetch. A superseded entry
   answers fetched sectors from the fill buffer and other sectors from the
   array as it was when the entry was superseded. A filled entry keeps
   answering from the array.
#. A write-through, streaming or uncached write waits for every unfilled
   no-allocate entry of its line that fetches one of its sectors, whether or not
   the entry is still open, and for every open no-allocate entry of its line
   that took one of its sectors from the cache as a copy. This holds whatever
   the requesters and groups of the write and of the entry's reads, so no read
   accepted after the write's answer merges into a fetch issued before the write.
#. A write waits for an entry that will fill one of its sectors, or for any
   entry whose read targets will read one of its sectors from the array. While a write waits for a named entry, any read
   of the same line that reaches T2 waits behind it in the replay queue,
   whatever the region's policy, and neither merges nor allocates.
#. A write-back write joins only the newest unfilled, not superseded,
   allocating entry of its line as a write target. A read that allocates on
   such a line supersedes that entry and takes over its write targets, whose
   bytes its fill keeps and whose sectors it leaves dirty (P5). The older
   entry's fill buffer line receives a copy of those sectors (P6).
#. When a region leaves write-back, requests that captured the old policy
   drain first, then every dirty sector of the region is written back and
   marked clean, and the change is reported complete after the last B. Remote
   agents may write the region only after that.
#. No merge into an entry once its last beat is written. The last array read
   of a walk is ordered ahead of any T2 access in the same cycle.
#. No merge into a superseded entry. An entry can be superseded before, during
   or after its beats, because every beat is also in its fill buffer line (P4),
   and a superseded entry writes nothing to the array from the cycle it is
   superseded.
