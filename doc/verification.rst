Verification
============

The slice is verified at two levels. The top-level testbench (``dv/tb``) drives
``bzm_top`` from C++ under Verilator and under the simulator, with a
transaction-level reference model written from the interface specification, an
AXI memory model with 40 to 400 cycles of out-of-order latency (in order per id),
error injection and simulated remote writers, and a scoreboard that checks every
response against the visibility rule. Every run starts from a random initial
state, holds reset, and checks the concurrent assertions of the RTL. Unit
testbenches exist for the RAM wrappers, the register block, the MSHR file, the
fence engine and the replacement logic (``dv/unit``).

Regression
----------

``make test`` runs the unit testbenches on three seeds under both simulators and
the regression list ``dv/tests/cases/regress.list`` (directed and random tests on
fixed seeds, with response and AXI backpressure, errors, reset in mid-traffic and
requests in the first cycle after reset). Tests that fail for a known reason
are listed in ``dv/tests/known_issues.list``; they are reported on every run and
do not fail it.

``dv/tb/run_tests.sh`` runs ``-j`` tests at once, every core by default, and
starts the longest cycle budgets first. The make targets pass ``JOBS`` to it and
to the Verilator builds, and CI sets ``JOBS`` to the number of cores.

Replacement
~~~~~~~~~~~

The tree-PLRU state and victim choice have their own testbench
(``dv/unit/plru``, ``make unit-plru``). Its model keeps, for each node of the
tree over the 16 ways, which child was touched last, and finds the victim by
going the other way wherever that side holds a candidate. Candidates are the
unpinned invalid ways if there are any, otherwise the unpinned ways. The model
never reads the state bits, so it holds for any encoding. A node is unknown
after a clear until a touch passes through it, and the check then accepts every
way the unknown nodes allow. Directed touch orders, each way alone unpinned or
invalid, all ways pinned, and 20,000 random steps over pins, invalid ways, hits,
allocations and clears give about 18,000 checks with a single allowed victim,
each of the 16 ways among them.

At the top level, ``plru_writeback_victim`` fills one write-back set with 16
dirty lines, touches them in a seeded order, and then writes 48 further lines of
the set, each of which writes one line back. The line seen on AW must be one
that the same model allows. The state left by the tag walk is unknown to the
test, so all 2^15 start states are carried and those that disagree with an
eviction are dropped. The run fails when none is left.

Reset
~~~~~

``reset_mid_traffic``, ``reset_errors_traffic`` and ``reset_first_cycle`` reset
the slice under random traffic with fills, hits and write-backs in flight, for 1
to 20 cycles, with requests already waiting at the port. The first must be
accepted in the first cycle ``o_req_ready`` is high after the tag walk.
``reset_first_cycle`` offers nine more back to back behind it (misses of each
policy, writes, a hit on a line just written, acquires and a release), and then
a read that is served from an eviction. The three tests share the set-up in
``dv/tb/traffic.cpp``.

Fair admission
--------------

Use case 4 (``uc4_fairness``) runs the hot-spot load of the reference document
on fair contention resolution for input-buffered ATM switches (section 3.2):
even groups read eight hot lines at every scope and odd groups spread over 256
lines each, all in the streaming region. Every 4,096 cycles we read CNT_ALLOC of
each group and compute each group's share by water-filling as the interface
specification defines it (section "Fair admission"). The counters are read one
after another, so group g's window is shifted by 2g cycles, and the testbench
follows the counter lag exactly.

Each of the 64 requesters holds a queue of ready reads. A requester keeps six
reads either ready or accepted and unanswered, and makes a new read as soon as
one is answered, so 384 reads are live against 128 entries. The request port is
fed in a fixed round-robin order over the requesters. In a cycle with the port
free, it takes the oldest ready read of the first requester after the last one
served that has one.

The testbench decides in every cycle, for every group, whether the group has a
read waiting for an entry:

* A read is live from the cycle it can first be offered (the cycle after it is
  made) through the cycle of its answer.
* An AXI read is in flight from its AR handshake through its last R beat. The
  last beat is matched to the oldest burst in flight of the same ARID and line.
* A live read waits in a cycle unless an AXI read of its line is in flight whose
  ARUSER scope is its own or wider.
* A group is backlogged in a window when it has a waiting read in each of the
  window's 4,096 cycles. Its demand is then unbounded, and any other group's
  demand is its own allocations.

The test prints one table per window (group, backlogged, cycles without a
waiting read, share, allocations, deviation, allowance) and fails if any group's
allocations differ from its share by more than a tenth of the share, rounded up
to a whole allocation. A window with no backlogged group also fails the test,
because there every share equals the group's own allocations and the check
cannot fail. So does a window end with no more than 128 reads live. Before the
load starts, the judgement is run on nine windows built by hand and must put
exactly the expected groups outside the allowance (for example, with every group
backlogged, 130 allocations against 70 puts both groups outside and 110 against
90 puts neither, and with three groups backlogged beside idle groups at 10, a
level of 50 puts 40 and 60 outside).

``make uc4`` runs the test on seeds 1 to 5 with a 60,000-cycle budget, eight
windows each:

====  ===============  ==============  ===================
seed  worst deviation  windows judged  backlogged groups
      (of the share)                   per window
====  ===============  ==============  ===================
1     2.6%             8 of 8          8 (the odd groups)
2     4.1%             8 of 8          8 (the odd groups)
3     3.1%             8 of 8          8 (the odd groups)
4     2.8%             8 of 8          8 (the odd groups)
5     2.9%             8 of 8          8 (the odd groups)
====  ===============  ==============  ===================

No group window lies outside its allowance, so the target of at most 10% is met
on all five seeds. In every window the odd groups, and only they, are
backlogged. Reads of the hot lines are mostly covered by an AXI read of their
line at their scope or wider, so an even group has no waiting read for 2,065 to
3,554 cycles of each window, its demand is its own allocations and its share
cannot differ from them. The check therefore judges the split of the entries
among the odd groups against the entries the even groups leave, and does not
judge whether the even groups are held below a fair level. The load line of the
test gives 0.65 reads accepted per cycle, about 123 AXI reads in flight and
about 119 reads waiting for an entry on average.

The definition of a group's demand was changed twice before this result, with
the 10% target unchanged. The first form added to a group's allocations its
reads outstanding at the window's end, which counted reads that already had an
entry and saw only a snapshot of the backlog. The second counted a read as
waiting only from the cycle it was offered at the request port, where the load
held one read at a time, so no group was ever backlogged and the test judged
nothing. The present form counts the reads ready at each requester, and the load
was given per-requester ready queues to match.

The counters are checked against the ARs of each group's own lines. Between
window ends, a group's count must lie between its ARs and its ARs plus its
reads outstanding, because every entry issues one AR after it is allocated. The
hot lines are shared by the even groups, so only their sum is checked. After the
drain the counts must equal the ARs exactly.

Four directed tests free one entry at a time while every other entry is held:

* ``fair_credit_lapse``: four groups wait, and frees are spaced so that a
  period ends between any two allocations and several periods end with credits
  unused. Under the scheme every run of four allocations takes each group once,
  for FAIR_PERIOD of 1, 3, 16 and 64.
* ``fair_credit_catch_up``: one group takes three entries in a period while a
  second starts to wait, so the second must hold three credits and take the
  next three freed entries, where rotation alone would alternate. The period
  phase is not visible at the ports, so of two repetitions one must show this.
  A credit is spent when an entry is promised, but the count rises only at the
  allocation, so a period end between the two earns a fourth credit. The second
  group may therefore take the first five freed entries (four credits and its
  rotation turn), and the test fails at six. Seeds 4, 5, 7 and 8 show five.
* ``fair_blocked_credit``: one group waits on a set whose 16 ways are pinned by
  held fills. Credits are capped by backlog, so at most that group's four
  waiters' worth of freed entries can be kept from a second waiting group.
* ``fair_queue_full``: 56 reads of four groups wait, more than the 32-entry
  replay queue holds, and each run of four allocations must still take each
  group once. A write, a release and two acquires that wait at the port behind
  the reads must be answered.

Mode changes and counters
-------------------------

Use case 6 (``uc6_mode_changes``) walks two regions through every ordered pair
of the four policies and CTRL through every ordered pair of the three merge
modes, under random traffic with acquires, releases and remote writes. Remote
agents keep out of a region while it is write-back and, after it leaves
write-back, until CTRL.CLEAN_BUSY reads 0. The lines they write are never written
through the slice. ``uc6_wb_exit_remote`` takes a region with dirty lines out of
write-back under traffic, checks that CLEAN_BUSY is set at once and that the
slice and memory agree once it clears, and then hands the lines to a remote
agent.
``mode_change_in_flight`` holds a write in the replay queue while its region
turns write-back, and an entry born closed in no-merge mode while the mode
returns to scoped.

Every counter is compared with a count that the testbench forms itself:

==========================  ======================================================
counter                     test and reference
==========================  ======================================================
CNT_ALLOC, CNT_MERGE        ``counters_stream_exact``: streaming reads on lines
                            owned by one group each, so every read either merges
                            or allocates an entry with one AR;
                            ``counters_alloc_exact``: every request type on
                            write-back and write-through lines owned by one group
                            each, without evictions, so every entry issues one
                            AR; ``counters_alloc_merge`` (directed)
CNT_ACQ_STALL               ``counters_stream_exact``: at most the cycles the
                            acquires were outstanding, and for one acquire on a
                            held fill at least the hold less 8 cycles
CNT_RD_BYTES, CNT_WR_BYTES  32 bytes per R or W beat, at the end of every random
                            test and after each request in ``counters_exact``;
                            ``uc1_stream_bw`` and ``uc5_hit_rate`` compare them
                            over their windows cycle for cycle, and
                            ``counters_stream_exact`` across a CNT_CTRL clear
                            under traffic
CNT_RD_ERR, CNT_WR_ERR      error bursts seen at the AXI port, in the random and
                            error tests
CNT_POISON_DROP             ``err_poison_drop``, ``poison_dirty_sectors``
==========================  ======================================================

Scopes and epochs
-----------------

Directed tests hold fills in the AXI memory model and count its reads per line,
scope and epoch. The memory model can hold the R beats of a line or an id, stop
a burst after a given number of beats, and hold the B of a line. It also flags
an AR of a line while a write to that line awaits B, unless the AR's sectors lie
outside the write's burst and a read of the line accepted before the write's AW
is still unanswered. That is the interface specification's rule for evictions
and write-through writes seen from the ports.

================================  ==================================================  =============
test                              checks                                              status
================================  ==================================================  =============
``line_freshness_sectors``        Dirty sectors make a DIE fill partial, then DEVICE  passes
                                  and SYSTEM reads take the rest of the line. At
                                  most one AR per line, scope and epoch, and none
                                  once a scope has filled.
``acquire_stream_long_fill``      48 acquires pass a DIE fill held over 400 cycles,   passes
                                  then every entry is held with misses queued.
                                  DEVICE and SYSTEM acquires are answered within 8
                                  cycles and DIE acquires wait.
``acquire_around_fill_return``    An acquire is accepted from about 7 cycles before   passes
                                  to 7 cycles after the last R beat of the fill it
                                  orders, and a later read returns the released
                                  remote value.
``read_waits_on_failed_write``    Reads parked behind an eviction or a write-through  passes
                                  write that ends in SLVERR get errors and no AR.
                                  Later reads get errors until the table is cleared
                                  and the line written whole.
``read_merges_past_superseded``   A writer's DIE read next to a superseded entry      passes
                                  returns its write, and the DEVICE read allocates a
                                  second entry at once.
``superseded_mid_fill``           A read waits for an entry stopped after 1 to 3 of   fails: checks
                                  its 4 beats. Swept around the first beat, a read    the earlier wait;
                                  supersedes the entry when accepted 4 or more        its data checks
                                  cycles before it and waits from 3 cycles after      pass
                                  it. The older entry's targets get its whole fill,
                                  and the newer data stays in the array.
``supersede_write_targets``       A partial write-back write allocates E0, held or    passes
                                  stopped after 0 to 3 beats. A DEVICE read
                                  allocates E1 at once and takes over the write
                                  target, and in half of the rounds a SYSTEM read
                                  supersedes E1 too. Every read returns the
                                  write's bytes, in both fill orders.
``scrub_under_full_rate``         65,536 DEVICE acquires under all-hit traffic. Each  passes
                                  acquire is answered within 8 cycles, no hit line
                                  is fetched, and lines left alone over the epoch
                                  wrap miss.
``epoch_wrap_stale``              Lines filled in five consecutive epochs and read    passes
                                  at DEVICE once the epoch has wrapped to the middle
                                  one return the remote value.
================================  ==================================================  =============

The first review's literal case 3, a DIE fill of sectors 0 and 1 followed by a
DEVICE fill of sectors 2 and 3, cannot be made on the slice, because an
allocating entry fetches the whole stale part of its line. The test reaches
partial fills through dirty sectors instead.

The order of two events within one cycle cannot be seen at the ports.
``acquire_around_fill_return`` moves the acquire's acceptance over about 15
cycles around the last R beat and fails unless offsets -2 to +2 were all reached. The
acquire's T2 then meets the fill's completion in the same cycle, and in the
cycles on either side, for any difference of up to five cycles between the two
paths.

Coverage
--------

``make coverage`` runs the regression list on a coverage build and fails below
90% of the lines or branches of ``rtl/``. The macro models in ``rtl/macros`` are
simulation models of ASAP7 macros, not design, and are excluded, as are the
constant functions of the RAM wrapper that run only at elaboration; the reasons
are in ``dv/tb/coverage.vlt``.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` was drawn once with 30 one-line faults by
``dv/mutants/draw.sh`` with shuf over the eight units' logic, 15 in control logic
and 15 in data paths, each with its fault from a fixed operator list and the test
that must catch it. They are deliberate test bugs: ``dv/mutants/run.sh`` applies
each to a copy of the RTL and never to the product.

``make mutants`` runs every row of the eight units. Rows run in parallel, each in
its own copy of ``rtl/`` with its own build folder and one compile job
(``MUTANT_JOBS`` rows at once, ``JOBS`` by default, so every core in CI). A row
passes only when its test fails on the mutant (a cycle watchdog counts) or when
``dv/mutants/waivers.tsv`` gives its reason. A survivor, a wall-clock time-out, a
build error and a row whose line is gone all fail the run, and so do more than
two waivers.

The first run of the whole table gave 24 killed and 6 survivors. The six, all
deliberate test bugs, now end as follows:

=====  ======  =====================================  ==========================================
id     unit    deliberate test bug                    outcome
=====  ======  =====================================  ==========================================
M01    req     victim way selection in the PLRU tree  killed by ``unit-plru``
M20    req     PLRU touch of a tree node              killed by ``unit-plru``
M11    req     fence term of the rule that holds a    killed by ``held_miss_takes_freed_entry``
               miss in T2
M27    axi     error flag of fill beats served from   killed by ``forwarded_read_failed_write``
               evicted data                           and by ``read_forwarded_from_eviction``
M23    axi     reset value of the fill hold flag      waived
M24    data    reset value of a bank pipeline flag    waived
=====  ======  =====================================  ==========================================

Notes on them:

* M11 makes the held miss give way to any request waiting at the port, not only
  to a fence. A fence therefore still passes at once, and
  ``acquire_past_held_miss`` (a DEVICE acquire offered behind a miss that holds
  T2 for an entry and a second miss, answered within 8 cycles of its acceptance)
  passes on the mutant as on the design. It stays in the regression as a check
  of use case 2. The mutant is caught by ``held_miss_takes_freed_entry``. With
  every entry waiting on a held fill, a miss holds T2 with misses behind it in
  T1, S0 and at the port, and the request at the port must not be accepted
  before the R beat that frees the entry the held miss takes. The same test
  checks that the held miss is issued first, within 10 cycles of that beat (the
  entry-lifetime budget of use case 1), and that the misses behind follow in
  acceptance order. ``uc1_stream_bw`` on the mutant gave 0.927 of the read
  bandwidth against 0.950 on the design, still above its target, so the fault
  costs bandwidth but no stated figure.
* M27 is caught by a read of a dirty line whose write-back waits for B: in
  ``read_forwarded_from_eviction`` both halves must come from the eviction data
  without an AXI read and without error. The table names
  ``forwarded_read_failed_write``, which landed for the same row first.
* M23 and M24 survive the whole regression list (83 runs, each mutant built
  alone), the reset and eviction tests above among them. After reset the
  request port stays closed for the 256-cycle tag walk and the downstream
  interconnect is reset with the slice, so neither unit receives work while the
  reset value could matter. They are waived with these reasons in
  ``dv/mutants/waivers.tsv``. They are not proved equivalent: a proof needs the
  whole slice, since each unit alone can see work right after reset.

M10 (the condition under which the target slot count changes in
``bzm_mshr_slots``) left the table when a timing change replaced its line: the
count now moves between registers held one below and one above it. The rule of
the table lets a row leave only for that reason or a failed build, and a later
draw only adds rows, so the table holds 29 rows until the next draw (14 in
control logic, 15 in data paths).

The run now gives 27 killed and 2 waived of 29.

Run times
~~~~~~~~~

Measured on the shared 8-core machine with at most three cores, while other jobs
kept its load average between 5 and 16:

============================  ==================================================  ==========
run                           command                                             wall clock
============================  ==================================================  ==========
mutant table, 30 rows         ``make mutants JOBS=3``                             400 s
regression list, 83 runs      ``dv/tb/run_tests.sh ... --no-sim -j 3``            30 s
Verilator build of the slice  ``make tb-build JOBS=3``                            72 s
coverage build and its runs   ``make coverage JOBS=3``                            205 s
============================  ==================================================  ==========

The coverage run was timed before the split of the AXI master into read and
write sides was picked up, the regression and the build after it, and the mutant
run on the latest tree with the fairness tests. Of the 30 mutant rows, 25 build
the whole slice with the simulator and 5 run a unit testbench. The mutant run
used 20 CPU minutes in all, so on eight idle cores it should take a few minutes.
That was not measured.

A whole ``.ci/run`` on a clean clone, with an empty home folder, on the idle
8-core machine (``JOBS`` 8) took 693 s: lint, elaboration check, formal proofs,
coverage, the 29 mutant rows and ``make test`` with 109 regression runs, all
passing. Before the parallel runs it took 18 minutes with 12 mutant rows.

With few build jobs Verilator concatenates its generated files into a few large
groups, and the compiler takes far longer on them: the Verilator build of the
slice took about 6 CPU minutes as one group and 4 as separate files. The builds therefore pass
``--output-groups 64``, which keeps every file its own compile.

Formal proofs
-------------

``make formal`` proves the invariants of the requirements and the progress of the
queues with SymbiYosys, each on one unit, or two units wired as in the slice, at the
smallest sizes at which requests meet on one line, entry or slot. Every proof reads
a copy of the slice package with some sizes set smaller
(``dv/formal/reduce_pkg.py``, sizes in the Makefile's ``FORMAL_SIZES_*``), and
``dv/formal`` holds one ``.sby`` file and one harness per proof. The harness drives
the unit's inputs as the rest of the slice may. Its assumptions are rules that
neighbouring units keep. Most of them are also asserted in the slice (for example
``a_alloc_line`` and ``a_one_command`` in ``bzm_mshr_cam``), so the top-level
regression checks them. The others follow from how the neighbouring unit forms its
outputs: a supersede only where the CAM reports a writer, a merge into the CAM's
candidate, and an acquire's marks that come with its close.

We keep the state small with two abstractions. The MSHR proofs watch one target,
which the harness marks with the low tag bit and which may be any target of the
run, and give all other targets the same record. Lines are two bits, ways and
sets one, so the solver can put any two requests on one line or one set.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 30 13 20 11 14

   * - proof
     - property
     - unit
     - sizes
     - engine
     - result
   * - ``mshr_walk``
     - Each target is answered exactly once: the watched target leaves the walk
       at most once, whole and from the entry it was added to, and its entry is
       not freed while it is still in the list.
     - ``bzm_mshr``
     - 2 entries, 4 target slots, 4 lines
     - k-induction (smtbmc, k = 8)
     - unbounded, proved
   * - ``mshr_open``
     - At most one merge-open entry per line and scope, over allocations,
       merges, closes, supersedes and fills.
     - ``bzm_mshr``
     - 4 entries, 4 target slots, 4 lines
     - k-induction (smtbmc, k = 6)
     - unbounded, proved
   * - ``scope_fence``, acquire
     - No acquire is acknowledged, from a slot or at T2, while an entry it
       counted is unfilled.
     - ``bzm_scope``
     - 2 fence slots, 2 requesters, 3 entries
     - k-induction (smtbmc, k = 4)
     - unbounded, proved
   * - ``scope_fence``, early
     - As above, and no release is acknowledged while a write it counted is
       outstanding.
     - ``bzm_scope``
     - as above
     - abc bmc3
     - bounded, depth 10, no failure
   * - ``scope_fence``, late
     - A fence slot whose wait is over is answered within 2 × FENCES + 2
       cycles with ``i_rsp_ready`` high, and the head of the T2 acknowledgment
       queue within 2.
     - ``bzm_scope``
     - as above
     - abc bmc3
     - bounded, depth 18, no failure
   * - ``wb_order``
     - No fill overtakes the write-back of its line: a read loaded into the AR
       register never finds a write of its line that was live when it was
       loaded.
     - ``bzm_wb`` with ``bzm_axi_read``
     - 4 buffer entries, 2 MSHR entries, 4 lines
     - abc pdr
     - unbounded, proved
   * - ``fair_replay``
     - A replay-queue slot that can be offered is taken within
       RQ_ENTRIES + 1 cycles with ``i_replay_ready`` high, unless an older slot
       is re-armed during its wait.
     - ``bzm_fair``
     - 4 queue slots, 16 groups
     - abc pdr
     - unbounded, proved
   * - ``mshr_fifo``
     - Every word pushed into an MSHR queue leaves once and in push order.
     - ``bzm_mshr_fifo``
     - 4 words of 3 bits
     - abc pdr
     - unbounded, proved
   * - ``mshr_slots``
     - No target slot is handed out while owned, and the free count plus the
       owned slots is the slot count.
     - ``bzm_mshr_slots``
     - 4 slots
     - abc pdr
     - unbounded, proved

The k-induction proofs carry invariants that make their properties inductive,
each asserted and so proved with them:

* ``mshr_walk``: the invariants of ``mshr_open`` below, and the target lists.
  The slots of each valid entry form a chain from its head, or from the slot the
  walk shows, to its tail, through the target table as the registered merge will
  leave it. The chains and the free slots (staged, arriving from the store,
  waiting in the store, never used) share no slot and hold every slot, the free
  count equals the free slots, and the walk's registered record is the table's.
  The watched target sits exactly once in its entry's chain until it leaves, and
  no other record carries its mark.
* ``mshr_open``: the next free entry is the lowest free one and the free count
  matches the valid bits, the CAM's registered line match agrees with the entry
  lines, every entry in the read-issue or walk queue or presented on AR is valid
  and queued once, and the reads in flight are exactly the issued, unfilled
  entries.
* ``scope_fence``, acquire: every busy fence slot agrees with the reference
  check in state and kind, a waiting acquire slot's count equals the reference
  count of its unfilled entries, the counts of unfilled entries by scope agree
  with the entries, an entry carries a slot's wait bit only while that slot waits
  for it, and a locked response names a queued acknowledgment or a done slot.

Each property also runs as a concurrent assertion in the top-level regression,
under Verilator and under the simulator:

==========================  ====================================================
property                    concurrent assertion
==========================  ====================================================
targets answered once       ``a_walk_outstanding``, ``a_walk_last_count``,
                            ``a_slot_take_free``, ``a_slot_no_double_free``
                            (``bzm_mshr``), and the scoreboard's check that every
                            request has exactly one response
one merge-open entry        ``a_open_unique`` (``bzm_mshr``), checked for each
                            new open entry against every other entry
acquire after fills         ``a_acquire_at_t2``, ``a_acquire_after_fills`` and
                            ``a_pending_unfilled`` (``bzm_top``), against the
                            MSHR file's entries and wait masks
fill after write-back       ``a_fill_after_write`` (``bzm_top``), against the write
                            buffer's live entries
fence answer bound          ``a_slot_answer_bound``, ``a_queue_answer_bound``
                            (``bzm_scope``)
replay service bound        ``a_replay_service`` (``bzm_fair``)
==========================  ====================================================

The checks in ``bzm_top`` reach into the units by name, because each compares
two units. The reference checks of the fence engine and the MSHR queues are also
bound into the unit testbenches (``dv/formal/scope_bind.sv``,
``dv/formal/mshr_bind.sv``).

Assumptions
~~~~~~~~~~~

* ``mshr_walk`` and ``mshr_open``: one T2 command a cycle, for a request looked
  up one cycle earlier, and an allocation on that line (``bzm_mshr_cam``
  asserts both). An allocation needs a free entry and a free target slot. A way
  allocation supersedes the line's writer exactly when the CAM reports one, at
  any point of the writer's fill. A merge goes to the CAM's
  candidate and adds sectors only to a no-allocate entry before its read is
  issued. Fill beats come only for reads in flight. The marks of an acquire come
  with its close. Lookups, ready signals and the AXI side are otherwise free.
* ``scope_fence``: requester ids below 2, one acceptance a cycle, completions
  only of accepted writes, releases at T2 in acceptance order with their colour,
  allocations into free entries, fills of valid entries, and marks and wait
  masks as the MSHR file sets them. ``i_rsp_ready`` is free.
* ``wb_order``: allocations into a free entry with at least one sector,
  captures of held entries not yet captured, pins of held evictions, and a B
  only after the entry's AW. Write data, buffer reads and R beats carry no order
  and are left idle. Reads from the MSHR file are free apart from a non-empty
  fetch mask.
* ``fair_replay``: T2 reports each replay once and pushes a new request only
  into a free slot. Admission is idle, so a waiter for an entry is ready only
  once granted. Wake levels and ``i_replay_ready`` are free.

Progress bounds
~~~~~~~~~~~~~~~

Both bounds count cycles in which the consumer takes work, because nothing can
leave while it does not. They are the fairness assumptions of the proofs.

* Fence acknowledgments. A fence slot whose wait is over is answered within
  2 × FENCES + 2 cycles with ``i_rsp_ready`` high, 6 in the proof and 34 at full
  size, and the oldest acknowledgment given at T2 within 2. The data unit's
  response stage takes a fence acknowledgment in every cycle the response port
  is ready or empty, and holds it one cycle, so at the ports an acquire or
  release whose wait is over is answered within 36 cycles with ``i_rsp_ready``
  high. The proof is bounded
  (depth 18), and the bound at full size is checked by ``a_slot_answer_bound`` in
  simulation only.
* Replay queue. A slot that can be offered (valid, not in flight, its wake
  condition true, no older slot of its line and group ahead) is taken by S0
  within RQ_ENTRIES + 1 cycles with ``i_replay_ready`` high: 5 in the proof,
  where 4 fails, and 33 at full size. The bound assumes that no older slot is
  re-armed by T2 during the wait. A re-armed slot keeps its age, and since a
  replay passes S0 to T2 and back in five cycles, five or more older slots that T2
  keeps re-arming with their wake condition true could hold a younger slot back
  without a bound. The queue's order gives no bound in that case, and neither
  the proof nor ``a_replay_service`` covers it.

Reachability
~~~~~~~~~~~~

Every proof has a cover run, so the assumptions are known to leave the cases of
interest reachable within the depths used:

* ``mshr_walk``: every target slot in use with the watched target among them,
  and then the watched target answered, at step 7 of 12. ``mshr_open``: two
  open entries of one line at different scopes (step 4) and a supersede
  (step 3).
* ``scope_fence``: both fence slots busy with the T2 queue full (step 7 of 10),
  an acquire and a release that waited in a slot and were then answered
  (steps 3 and 5).
* ``wb_order``: a read parked behind a write of its line and sent once the
  buffer emptied, and a read forwarded from an eviction with the buffer full.
* ``fair_replay``: the watched slot at its longest wait of 5 with the queue
  full, reached at step 11 by a bounded run (depth 14) that must fail an
  assertion against it, because the cover search took minutes per step in this
  unit.

Limits
~~~~~~

* ``mshr_walk`` needed its list invariants. Without them abc pdr left it open
  after 15 minutes, and a bounded check took over a minute for step 14 and six
  for step 15.
* The release part of ``scope_fence`` and the answer bound are bounded (depths
  10 and 18). Induction for them needs invariants that tie the write counts and
  release colours of the engine to the reference, which were not written.
* The proofs hold at the reduced sizes. The bounds at full size are derived from
  the same argument and checked in simulation, not proved.

Checking the check
~~~~~~~~~~~~~~~~~~

A proof target passes only when sby exits 0 and every task in its ``.sby``
file logs a pass (a run that expects a failure passes when it fails). A failed
or undecided task, a missing log line and the wall-clock limit
(``FORMAL_TIMEOUT``, 900 s per proof) fail ``make formal``. We planted one fault
for each new proof in a copy of the tree under ``build/`` and ran the proof's
make target there:

==================  =======================================================  ===============================
proof               planted fault                                            outcome
==================  =======================================================  ===============================
``mshr_open``       an allocation no longer closes the open entry of its     fails at step 4, exit 2
                    line and scope
``mshr_walk``       a merge no longer moves the tail of its entry            the list invariant fails at
                                                                             step 4 (the merged slot is in
                                                                             no chain), exit 2, and with
                                                                             the earlier bounded check
                                                                             ``p_walk_kept`` at step 6
``scope_fence``     an acquire with one counted entry left is acknowledged   fails at step 2, exit 2
                    at T2
``wb_order``        a new read ignores the write buffer's block              ``p_fill_after_write`` fails at
                                                                             step 3, exit 2
``fair_replay``     the youngest ready slot is offered first                 ``p_replay_served`` fails, exit 2
==================  =======================================================  ===============================

Run times
~~~~~~~~~

``make formal JOBS=2`` took 204 s of wall clock on the shared 8-core machine, with
its load average near 25 from other jobs. The tasks of one proof run in parallel,
two at a time. The times of the tasks in that run were:

==================================  ==========
task                                wall clock
==================================  ==========
``mshr_fifo``                       2 s
``mshr_slots``                      24 s
``mshr_open``, prove and reach      11 s, 18 s
``mshr_walk``, prove and reach      21 s, 5 s
``scope_fence``, acquire and reach  6 s, 10 s
``scope_fence``, early and late     88 s, 80 s
``wb_order``, prove and reach       2 s, 2 s
``fair_replay``, prove and reach    48 s, 24 s
==================================  ==========

The ``mshr_walk`` times are from a separate run after its list invariants were
added, when it became an unbounded proof. An earlier run of the proofs took 349 s with the load between 19 and 27, so
the figures vary by a factor of about two with the load.
