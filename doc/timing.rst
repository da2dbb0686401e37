Synthesis and timing
====================

The slice is synthesized whole, at full size, for ASAP7 at the slow corner and timed
against its one clock of 2.5 ns (400 MHz). In the first run the netlist met that
clock only by the synthesis estimate of the layout, with 2 ps to spare, and missed
it by up to 334 ps when timed as it stands. The failing paths came from five
structures, each of which needed an RTL change. The clock is the requirement's figure and is never relaxed to
make a path pass. The latest run meets it in both views, as described below.

Latest run
----------

The slice is synthesized for paths 8% longer than its layout estimate (the make
variable ``SYNTH_DERATE``, 0.08), and the reports time the netlist at the clock
of the constraints. The last ``make synth``, on commit 829595c (the RTL of this
release), gives 354,530 cells (70,341 registers). The layout estimate, with the
derate, meets the clock with 4 ps to spare, on a path from
``u_req.t2_entries_r[447]`` into ``u_req.t2_entries_r[243]``, and the netlist
view meets it with 112.2 ps to spare at every endpoint.

=========  ===========  =================  ==================================
unit       worst (ps)   failing endpoints  worst endpoint
=========  ===========  =================  ==================================
bzm_req    +203.6       0                  T2 tag entries
bzm_mshr   +210.5       0                  ``u_cam.t2_r`` (CAM stage 2)
bzm_scope  +157.1       0                  ``werror_r``
bzm_fair   +112.2       0                  ``offer_slot_r``
bzm_data   +242.9       0                  ``u_out.u_rsp.out_data_r``
bzm_wb     +197.6       0                  ``park_fwd_part_r``
bzm_axi    +205.2       0                  ``u_read.park_count_r``
bzm_csr    +505.3       0                  ``prdata_r``
ports      +616.3       0                  ``o_wdata``
=========  ===========  =================  ==================================

The worst path of the netlist view stays inside ``bzm_fair``, from the ``id_r``
of one replay slot (fan-out 35, then 36) into ``offer_slot_r``. The tree before
the acquire admission of this release, with the changes below, gave 353,262
cells (70,333 registers), +183.5 ps in the netlist view on the same kind of path
and 14 ps by the estimate, with CAM stage 2, the PLRU bits, the fence slot state
and the successor bits outside the 100 worst endpoints.

The run before, on commit acfc71c (the RTL of this release, with the replay
queue at 35 places and reads not held back by drops that write nothing), gave
355,449 cells (70,200 registers) and 6 ps by the estimate, and missed the clock
in the netlist view by 56.5 ps at 7 endpoints. These were the bits of
``successor_r`` of entry 19 in ``bzm_mshr``, and every path started at
``u_req.t2_entries_r[511]``, the line-valid bit of way 7. It ran through the
victim pick and the outcome into the allocation valid, which was formed after
1.59 ns. The allocation valid and its supersede term then drove nets of 126 and
70 loads, which took 537 ps, and the hold and redirect enable of the entry took
another 400 ps to the successor bits. The tree before the changes below, whose
slice RTL differs from that commit only in comments, gave the same figures. We
made three changes, each against the path that failed in the run before it (see
Attempts):

* Successor. An entry that is not held loads the free entry into
  ``successor_r`` in every cycle, so a hold finds its successor already loaded.
  The redirect of a held entry to a new successor is registered with the new
  entry and the entry's match, and written one cycle later. Every reader of the
  successor (the release and redirect compares and the assertions) takes
  ``successor_now``, which applies the registered redirect, so an entry
  redirected twice in a row still matches. No T2 signal reaches the successor
  bits.
* Merge register. ``merge_r`` in ``bzm_mshr`` loads the T2 request's target in
  every cycle, and synthesis joined its id bits with the registered allocation
  group of ``bzm_fair`` and ``bzm_csr``. The joined flop then drove the 128 tail
  targets of the MSHR file ahead of the admission grant. With only the successor
  change, 65 endpoints failed in ``bzm_wb``, ``bzm_scope`` and ``bzm_req``
  (-80.8 ps at worst). The worst path into every failing register started at
  ``u_mshr.merge_r[22]`` and took 570 ps through its first two nets.
  ``merge_r`` now carries the keep attribute, so it is no longer joined.
* Grant. The next run failed by 26.5 ps at ``u_fair.committed_r[7]``, from one
  slot's ``valid_r`` (fan-out 39 on a small flop, then 41) through the
  oldest-waiter pick of the admission grant. The pick now reads ``waiter_r``, as
  T2 and the group rotation already did, and the assertion on the waiter copies
  holds them equal to the slot state in every simulation.

The units that none of these changes touches moved by up to 394 ps over the four
runs (``bzm_wb`` from -80.8 to +313.4 ps), so the margin of one run holds only
for its own netlist (section "Repeatability"). The tree after the last change
gave the same netlist byte for byte after edits to its comments and alignment.

Two more runs bracket the run on commit acfc71c. The tree with only the larger
replay queue gave 350,799 cells, -15.3 ps in the netlist view at one endpoint (from
``u_mshr.merge_r`` into CAM stage 2) and 6 ps by the estimate. The RTL of that
commit synthesized for paths 12% longer (``make synth SYNTH_DERATE=0.12``) gave
351,501 cells, -73.5 ps at 27 endpoints of ``bzm_mshr`` and -32.3 ps at 23 of
``bzm_wb``, with 7 ps by the estimate. None of the failing paths runs through
the changed logic, so we read the miss as the same movement of tens of
picoseconds that earlier runs showed (section "Repeatability").

The run on the tree before these two changes gave 350,006 cells and met
the clock in both views, with 22.4 ps to spare in the netlist view (from
``u_req.t2_entries_r[639]`` into ``u_scope.slot_r``) and 16 ps by the estimate.

The run before it, on commit 241a50e, gave 347,163 cells with +81.2 ps in the
netlist view (into the T2 tag entries) and +2 ps by the estimate. Two runs in
between, on trees with part of this release's changes, gave -13.0 ps in the
netlist view at 17 endpoints of ``bzm_req`` (from ``u_mshr.merge_r`` through
the T2 decision into the PLRU bits) with +29 ps by the estimate, and +39.4 ps
with +8 ps, so the figures still move by tens of picoseconds with any change
of the netlist (section "Repeatability").

An earlier run on the tree before the region registers moved into their own
module gave 346,923 cells, +99.2 ps in the netlist view (into CAM stage 2) and
+6 ps in the estimate, so the figures move by tens of picoseconds with any
change of the netlist (section "Repeatability").

On that earlier tree, the same RTL without the derate (``make synth SYNTH_DERATE=0``) also met the
clock in both views, with 12.3 ps to spare in the netlist view (five paths from
the T2 tag entries into fence slot state) and 9 ps in the layout estimate. A
derate of 0.05 misses by 21.5 ps in the netlist view at 6 endpoints in
``bzm_mshr`` and ``bzm_scope``, with the estimate met by 20 ps.

The three paths of the run before these changes
-----------------------------------------------

That run failed in the netlist view at ``u_axi.u_read.araddr_r`` (-214.4 ps,
from ``u_mshr.ar_line_r``), at ``u_scope.werror_r`` (-30.8 ps, from
``accept_r``) and at ``u_mshr.u_cam.t2_r`` (-13.6 ps, the deferred tag write).
Each got a structural change:

* Read issue. A read from the MSHR file enters one of two issue slots with the
  write buffer and failed-write check of that cycle, and each later cycle
  compares only the one buffer entry allocated in the cycle before
  (microarchitecture notes, section "Write buffer and AXI master"). The parked
  head uses a registered check of its own. The AR word loads whenever the AR
  register is free, and its valid, the slot pointer and the turn bit that
  selects the source are kept in four copies of a quarter of the word each.
  The AR enable and word read registers alone, apart from that one compare.
  ``bzm_axi`` went from -214.4 to between +38.5 and +269.4 ps in the six runs
  below. The ordering rules of the interface specification are unchanged.
  ``wb_order`` proves the first of them on the new logic (no fill overtakes the
  write-back of its line, per byte since reads are served in part from
  evicted data), and ``wb_issue`` proves the reads behind a failed
  write, the forward from eviction data and the order of writes of one line,
  both unbounded at reduced sizes (verification notes, section "Formal
  proofs"). The fill of a victim's way after its capture lies in the data unit
  and is in neither proof.
* Fence engine. ``accept_r`` drove the decoders of all 256 write counters
  (nets of fan-out 53 and 26). The registered write events are now kept in four
  copies, each decoded for a quarter of the requesters. ``werror_r`` has not
  failed in any run since.
* Tag array. The T2 pause came from the deferred fill through the select of the
  whole older write (a select of about 150 bits) into the decision. It is now
  formed from copies of the claimed way slices and sets alone, the deferred
  fill keeps its way decoded, and the select of the older write comes from four
  copies of the deferred fill's valid. The pause reaches the decision after
  about 0.4 ns instead of 0.9 ns, and no endpoint among the 100 worst of the
  latest run starts in the tag array.

Two smaller changes removed late enables that failed in one of the runs: the
failed-write table rows load the line of every B while free, and the write
buffer looks up the held sectors of a read with the registered read address.

Attempts
~~~~~~~~

Each row is one ``make synth`` on the RTL it names, with 1 to 3 threads, which
give the same netlist (see Repeatability). The netlist view is given in
picoseconds as worst slack with the failing endpoints in brackets, for the
units that failed in most runs, and the estimate as the time the layout estimate
had to spare.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - RTL
     - bzm_req
     - bzm_mshr
     - bzm_scope
     - bzm_axi
     - estimate
   * - before these changes
     - +71.4
     - -13.6 (1)
     - -30.8 (7)
     - -214.4 (41)
     - +13
   * - read issue only
     - -97.8 (69)
     - -56.8 (135)
     - -85.4 (11)
     - +269.4
     - +17
   * - first attempt: read issue, a copy of the release's write count in its
       fence slot, the deferred fill's way decoded, the table rows
     - -168.5 (150)
     - -88.0 (19)
     - -182.8 (96)
     - +173.3
     - +11
   * - second attempt: the pause from the claim copies
     - -90.6 (77)
     - -70.9 (11)
     - -19.8 (6)
     - +248.2
     - +10
   * - the same with the claims ORed and the registered read address
     - -111.2 (50)
     - -31.4 (6)
     - -226.6 (101)
     - +38.5
     - +7
   * - event copies in place of the count copy
     - -203.9 (453)
     - -115.5 (33)
     - -68.5 (74)
     - +99.9
     - +6
   * - the same with the older pending write of the tag array selected by four
       copies of the deferred fill's valid (kept)
     - -53.6 (6)
     - -82.1 (7)
     - -9.1 (3)
     - +130.8
     - +29
   * - third attempt, the tree before it (also ``bzm_fair`` -79.5 (153))
     - -108.0 (47)
     - -188.7 (7)
     - +63.3
     - +147.5
     - +34
   * - the admission's waiter copies and the field loads of free replay slots
     - +32.9
     - -88.1 (32)
     - -31.5 (1)
     - +229.5
     - +14
   * - the walked entry's tail taken with the entry (also ``bzm_fair`` -102.0 (3))
     - +100.1
     - +34.9
     - +15.8
     - +186.4
     - +27
   * - after the drop operation, with the waiting groups from the waiter copies
       (kept)
     - +6.0
     - -38.5 (5)
     - +73.0
     - +184.8
     - +21
   * - the same with a write-back bit per way for the victim (not kept, also
       ``bzm_wb`` -36.1 (1))
     - +15.3
     - -84.5 (8)
     - -46.1 (12)
     - -56.2 (1)
     - +4
   * - the kept RTL after the drop operation with every command's CAM result
       registered and picked by the registered command valids (not kept, also
       ``bzm_fair`` -82.6 (24))
     - -60.9 (69)
     - -51.5 (28)
     - -115.8 (43)
     - +244.7
     - +12
   * - the kept RTL after the drop operation with the command valids of CAM
       stage 2 passed through kept wires of their own (not kept, also ``bzm_wb``
       -83.8 (9))
     - -11.4 (3)
     - -122.1 (6)
     - -131.5 (49)
     - -121.9 (2)
     - +2
   * - the kept RTL after the write branch changes of the T2 decision (kept,
       also ``bzm_wb`` -64.5 (5))
     - +72.8
     - -22.6 (1)
     - +112.0
     - +156.7
     - +7
   * - the same with the drop and error bits of free write buffer entries loaded
       in every cycle (not kept, ``bzm_wb`` +75.3)
     - -122.9 (18)
     - +2.8
     - +173.8
     - +290.4
     - +5
   * - the same with the write buffer's error bit cleared when its entry is
       freed (kept, ``bzm_wb`` +166.5)
     - +108.3
     - +43.1
     - +66.7
     - -34.2 (2)
     - +5
   * - the same with every write buffer entry's first and last sector formed
       ahead of the AW pick (kept, the clock met in both views)
     - +46.5
     - +97.3
     - +12.3
     - +312.5
     - +9
   * - the same, synthesized with a derate of 0.05 (not kept)
     - +4.4
     - -16.4 (2)
     - -21.5 (4)
     - +335.5
     - +20
   * - the same, synthesized with a derate of 0.08 (kept)
     - +172.2
     - +99.2
     - +125.2
     - +313.3
     - +6
   * - the tree before the changes below, whose slice RTL differs from commit
       acfc71c only in comments (also ``bzm_fair`` +107.0, ``bzm_wb`` +167.7)
     - +72.5
     - -56.5 (7)
     - +60.1
     - +87.5
     - +6
   * - the successor loaded in every cycle and its redirect registered (kept,
       also ``bzm_wb`` -80.8 (61))
     - -5.7 (2)
     - +173.9
     - -17.9 (2)
     - +157.5
     - +5
   * - the same with ``merge_r`` kept apart from equal registers (kept, also
       ``bzm_fair`` -26.5 (1))
     - +125.4
     - +211.5
     - +77.1
     - +116.1
     - +4
   * - the same with the grant's waiter pick from ``waiter_r`` (kept, the clock
       met in both views)
     - +214.7
     - +185.7
     - +187.5
     - +284.3
     - +14
   * - the same with the acquire admission without a place and the merge mode
       taken at acceptance (commit 829595c, kept, the clock met in both views,
       also ``bzm_fair`` +112.2)
     - +203.6
     - +210.5
     - +157.1
     - +205.2
     - +4

``bzm_fair`` also failed in two runs (-187.8 ps at 154 endpoints with the read
issue only, -3.6 ps in the first attempt) and ``bzm_wb`` in two (-3.9 and
-16.3 ps). Every failing path of every run after the first row starts in the T2
tag entries or the T2 request, with the one exception of ``bzm_wb`` at -16.3 ps
(the reset input through the fill port handshake into the buffer read port,
fixed by the registered read address). Two of the last four rows are exceptions
as well. Their failing paths start at ``u_mshr.merge_r`` and at the ``valid_r``
of a replay slot (section "Latest run").

The run of the second attempt's fence slots (a copy of the release's write
count, loaded at T2 through an 8-bit select of 256 counters by the T2 request's
id) put the id on many more pins, and in the next run the fence slot state
failed by 226.6 ps on a path from the id's top bit (fan-out 69, then 98 and
128). The event copies replaced it. A run made for diagnosis, with the names of
some T2 decision signals kept, failed by 175.6 ps at the write mask of a tag
macro on a path from the deferred fill's valid, which selected the whole older
write with a fan-out of 106. That select now comes from four copies, and the
kept RTL gives the best figure of these runs. The figures of the units that no
change touched moved by up to about 300 ps between runs, as the section on
repeatability below describes, so no single run ranks the changes.

In the third attempt the worst paths at first started in the replay queue of
``bzm_fair``. Each slot's valid bit drives the whole queue (fan-out about 40 on a
small flop), and the admission grant of the T2 decision ORed the waiters of all
slots from it, so the grant was the late term into CAM stage 2 and the T2 tag
entries. The kept changes are these:

* The waiter state of every slot is kept in a register of its own, set and
  cleared with the slot, and the admission grant and the group rotation read only
  these. An assertion checks them against the slot state in every simulation.
* A free replay slot loads the line, id and kind fields of the registered update
  in every cycle, which takes the push select (fan-out up to 87) off their enables.
  A kept copy of the free bits drives these loads.
* The walk of an entry takes the entry's tail when it takes the entry, because no
  merge reaches an entry after its walk has begun. The walk's last target then
  compares two registers instead of selecting one of 128 tails, and that compare
  moves the next free entry register, which had failed by 88.1 ps. An assertion
  checks that the taken tail stays the entry's tail, and the walk proof holds the
  same as one of its invariants.
* A write buffer entry's error bit, which only the answer of a valid drop entry
  reads, is cleared when the entry is freed instead of by the allocation. The
  error bits had failed by 64.5 ps through the allocation valid after the write
  branch changes of the T2 decision.
* Every write buffer entry's first and last sector are formed from its own
  registers, and the one-hot AW pick selects them. The AW burst length had
  selected the picked entry's sectors through the encoded pick and searched them
  afterwards, and failed by 34.2 ps once the error bits passed.

Three changes aimed at the T2 decision's fan-out were measured and not kept. A
write-back bit per way, formed beside the victim pick, took the select of the
victim's whole entry off ``wb_ok``, but the same tree gave -84.5 ps in place of
-38.5 ps and failing endpoints in three more units. Registering the CAM result of
every command and picking among them with the registered command valids took the
late valids off CAM stage 2, but the pick then sat at the start of every path from
the CAM result into the decision, and the run failed at 164 endpoints with about
15,000 more cells. Kept wires of their own for the command valids into the CAM,
meant to part the CAM's loads from those of the entry updates, gave the worst
run of the round.

A first form of the write buffer change loaded the drop and error bits of every
free entry in every cycle. It passed ``bzm_wb`` and ``bzm_mshr``, but the same
run failed by 122.9 ps at 18 bits of the T2 tag entries, on a path from the T1
set through the T1 to T2 merge that the change does not touch, so it was not
kept. The run of the kept form passed every unit but ``bzm_axi``, whose AW burst
length failed by 34.2 ps on a path of the write buffer and the AXI master alone,
from an entry's valid bit through the AW pick. That path had passed by 156.7 ps
in the run before, and it passes by a wide margin with the sectors formed ahead
of the pick.

The RTL changes alone meet the clock in both views, with 12.3 ps to spare in
the netlist view and 9 ps in the layout estimate. Synthesis with a derate of 0.08
builds the paths for an estimate 8% longer, which leaves 99.2 ps in the netlist
view and 6 ps in the derated estimate, so the slice is synthesized that way. The
tightest paths of both views still start in the T2 tag entries, the T1 request
or the claim registers of the tag array and run through the T2 decision. Runs of
this round moved such paths by up to 200 ps after changes elsewhere, so every
change to the RTL needs a new run. More room has to come from a shorter decision
ahead of the command valids (the victim pick from the line-valid bits, for
example, could be formed a cycle earlier from the T1 tags with the T2 write
merged in), which was not done here.

Earlier changes
~~~~~~~~~~~~~~~

* Superseding and the hold of handed-over write targets: the release compares
  take the walk push before the T2 allocation, the pick of a parked entry is
  registered a cycle ahead, and ``arlen_r`` is formed from the spans between
  fetched sectors.
* The read-issue queue of ``bzm_mshr`` loads its tail slot in every cycle with
  room, and the fence engine's unfilled counts are formed ahead of the T2
  allocation.
* Four earlier changes to the read issue (loading AR in every free cycle, the
  successor index likewise, line compares made a cycle ahead in every unit, and a
  line-hit output with a release test on the counters) were each measured and not
  kept. They left 49 to 1,453 failing endpoints.
* A fan-out limit of 20 on the design failed by up to 198.8 ps and is not set.

Port paths
----------

Every port of ``bzm_top`` is registered on its way out, so no input reaches an
output through logic alone. We check this with the synthesis timer itself:
``make synth`` reports every path from an input port other than the clock to an
output port (``through.rpt``), and the latest run finds none. The report was
checked on a small design with a gate from an input to an output, where it shows
that path.

=================  ==========================================================
port               outputs and the flops that drive them
=================  ==========================================================
request            ``o_req_ready``, the room flag of the port stage
response           ``o_rsp_*``, the output registers of the response queue
APB                ``o_prdata`` and ``o_pslverr``, decoded in the setup phase;
                   ``o_pready``, low in reset; ``o_irq``, from the error status
                   and enable registers
AXI AW, AR         valid, address and burst fields of the issue registers
AXI W              ``o_wvalid`` and ``o_wlast`` from the beat registers,
                   ``o_wdata`` and ``o_wstrb`` from the write buffer's macro
AXI B, R           ``o_bready`` and ``o_rready`` registers
=================  ==========================================================

Two input-to-output paths were removed:

* ``i_req_*`` to ``o_req_ready``, through the write data slot check, the release
  room of the requester and the fence priority. The request port now ends in a
  staging register of two places, and its ready is a flop (interface
  specification, section "Request port"). The layout estimate had missed the
  clock by 6.9 ps on this path.
* ``i_psel`` and ``i_penable`` to ``o_pslverr``, through one gate. PSLVERR is now
  a flop that is high only in the access phase.

No input-to-output path remains, so none is listed with a reason.

Repeatability
-------------

Synthesis of identical RTL is repeatable. Two runs of ``make synth`` on the same
tree gave byte-identical netlists and identical reports (-134.7 ps in
``bzm_req``, -35.5 ps in ``bzm_mshr``, -303.1 ps in ``bzm_scope``), and the
final RTL gave the same netlist in two separate trees. A fix can therefore be
judged by one run of its own RTL.

The thread count does not change the netlist either. Three runs on one tree, two
with ``SYNTH_THREADS=2`` and one with ``SYNTH_THREADS=3``, gave byte-identical
netlists and reports (-108.0 ps in ``bzm_req``, -188.7 ps in ``bzm_mshr``, -79.5
ps in ``bzm_fair``). The kept RTL before the write branch changes gave the same
netlist with ``SYNTH_THREADS=1`` in a copy of the tree in another folder and with
``SYNTH_THREADS=2`` in the tree itself. The RTL after the write branch changes
and the latest run each gave the same netlist with one and with two threads, and
the plain build of the latest RTL stayed the same when simulation-only assertions
were added to the write buffer and the read issue. ``SYNTH_THREADS`` therefore sets only
the run time and is left free.

Figures that differed by up to about 300 ps for what was taken as the same RTL
(for example -169.8 and -108.0 ps in ``bzm_req``) cannot come from synthesis
itself, so those runs saw different trees. The main tree moved between them, and
a change to any unit gives a different flat netlist. The -108.0 ps is the figure
of the tree measured here before the third attempt.

The figures of one unit still move when only another unit changes, because the
netlist is flat and optimized whole. Two runs of ``make synth`` whose RTL differed
only in ``bzm_wb`` gave ``bzm_scope`` -261.5 and -53.1 ps, ``bzm_mshr`` -87.0
and +3.2 ps and ``bzm_req`` -81.3 and -115.2 ps. Among the runs made for the
fixes below, two that differed only in the kept T2 registers of ``bzm_req`` gave
``bzm_axi`` -18.7 and +257.3 ps and ``bzm_scope`` -93.2 and -170.3 ps. A unit's
own change is therefore judged by the paths into it, and a slack within about
200 ps of zero can turn negative after an unrelated change.

The ``bzm_fair`` and ``bzm_csr`` rows come from ``make synth SYNTH_THREADS=3``
after the fairness credits and the port-level acquire stall count were added
(313,617 cells, 64,818 registers, layout estimate met with 1 ps to spare). No
failing path of that run starts or ends in either unit. The T2 allocation
reaches the credit logic only through registers, so the admission adds no
adder behind the T2 decision.

The sections below record the first run and the fixes made since.

Set visits
----------

The epoch scrubber and the clean walk (``bzm_req_visit`` and the visit slot of the
tag pipeline) were measured with ``make synth`` against the tree before them. The
tree before gives the same figures with 1, 2 and 3 threads. The figures with the
set visits are from one thread.

===========  ===========  =================  =========================================
unit         before (ps)  with set visits    worst endpoint with set visits
                          (ps)
===========  ===========  =================  =========================================
bzm_req      +55.0        -65.7 (108         T2 tag entries, through the T2 decision
                          endpoints)         and its tag write
bzm_csr      +322.8       +403.4             counters
ports        +6.9         +56.5              ``o_req_ready``
===========  ===========  =================  =========================================

The other units moved as well although their RTL is unchanged (``bzm_mshr``
+30.5 to -108.7, ``bzm_wb`` -76.5 to -162.4, ``bzm_scope`` -176.1 to -175.9,
``bzm_data`` +146.5 to -23.9, ``bzm_axi`` +153.2 to -79.0). Their worst paths
start in the replay queue or the T2 decision and run through ``bzm_req``, and the
netlist is flat, so part of the change is the T2 outputs of ``bzm_req`` and part
is the synthesis of a different netlist. Runs of earlier revisions of the set
visits put the same units anywhere from +52.7 to -297.9, which shows how far the
figures move between netlists.

Paths that the set visits created, and their fixes, each measured by ``make synth``:

* Request port to the drain counters (-276.4 ps): ``i_req_addr`` through the
  region lookup into the count of write-back writes. Every write is now counted
  whatever its policy, and the acceptance, the final T2 pass and a new write
  target reach the counters from registers.
* Write-target and walk registers from the T2 decision (-250.1 and -151.7 ps):
  registered in the same way.
* T1 set select of a visit into the tag forwarding (-70.8 ps): a visit now
  carries its set in the line field of the request record, so T1 reads it from a
  register.
* T2 region lookup of the picked line into the tag write that the request behind
  sees (-39.6 ps): a line now takes two visits, the first keeps its policy in a
  register and the second writes it back.
* T1 forwarding, hold rule and ``advance`` into the T2 tag entries (-113.0 ps):
  S0 now leaves the cycle behind a visit empty, so the T1 to T2 merge carries
  only the request's own write.

The last failure of ``bzm_req`` was on the path that was worst before: the T2
tag entries through the T2 decision and its tag write back into the T2 tag
entries for the request behind (-260.9 ps, 899 endpoints). A search of the clean
walk's candidate in T2 instead of T1 was tried and gave -175.8 ps, so it was not
taken. The fix keeps the write's valid off the merge:

* The decision's one-hot way is cleared when there is no write, which made every
  way enable of the merge wait for the valid. The merge now takes the way before
  that gate. A write that is not valid has a zero mask, so applying it changes
  nothing, and an assertion in the decision checks that rule.
* The hit of the request behind no longer tests the valid either, because only a
  valid write sets the line mask.

With it ``bzm_req`` passed by 15.3 ps in that run.

Fences ahead of clean visits
----------------------------

A fence at the head of the port stage passes the clean walk's hold and enters S0
ahead of a clean visit. This adds the scrubber or clean decode of the offered
visit and the fence terms to the visit select of S0. It was measured with
``make synth SYNTH_THREADS=2`` against the tree without it, in two pairs of runs,
the second after other units had changed.

======  =================================  =================================
pair    ``bzm_req`` without (ps)            ``bzm_req`` with (ps)
======  =================================  =================================
first   -248.2, TNS -7,886, 162 endpoints  -187.0, TNS -30,202, 414 endpoints
second  -169.8, TNS -3,880, 40 endpoints   -108.0, TNS -3,036, 47 endpoints
======  =================================  =================================

The worst endpoint is in the T2 tag entries in all four runs. Units whose RTL
is the same within a pair moved by up to 312 ps (``bzm_wb`` -117.2 and +195.0
ps in the second pair), so the difference in ``bzm_req`` lies within the
movement between netlists. The layout estimate met the clock with 11 and 27 ps
to spare in the first pair and with 5 and 34 ps in the second.

Running it
----------

``make synth`` synthesizes ``bzm_top`` from ``rtl/bzm.f`` and writes the netlist and
reports into ``build/synth/``. The settings live in ``syn/syn.mk`` and the
constraints in ``syn/bzm_top.sdc``. The tool's own script and its version are in
``tools/``.

* Libraries: the RVT slow-corner NLDM files of the platform (AO, INVBUF, OA, SEQ
  and SIMPLE, in the platform's order for the WC corner), then the Liberty files of
  the four macros (``fakeram7_256x256``, ``fakeregfile_128x64``,
  ``fakeregfile_64x64``, ``fakeregfile_32x46``). The macros are cells of the
  netlist, never built from the simulation models in ``rtl/bzm_macros.f``.
* The platform's barred cells are not used (``*x1p*_ASAP7*``, ``*xp*_ASAP7*``,
  ``SDF*``, ``ICG*``).
* Every register stores the value of the RTL, never its complement, so the netlist
  can be checked for equivalence register by register.
* The technology, standard-cell and macro LEFs give the wire estimates.
* The netlist is flat. Buffer trees are built into it, because the layout flow keeps
  and repairs them.

=============================  ===================================================
report in ``build/synth/``      contents
=============================  ===================================================
``bzm_top.v``                  netlist
``synth.log``                  messages of the run
``results.rpt``                cells, registers, area, worst slack
``cells.rpt``                  cells and area by cell type
``units.rpt``                  worst and total negative slack of each unit
``unit_<unit>.rpt``            the worst path into each unit
``paths.rpt``                  the five worst paths in full
``endpoints.rpt``              the 100 worst endpoints
``failing.rpt``                every failing register with its worst bit
``failing_paths.rpt``          the worst path into each failing register
``estimate.rpt``               the latest paths of the layout estimate
``design_rules.rpt``           nets over the slew, capacitance and fan-out limits
=============================  ===================================================

Constraints
-----------

All values are in picoseconds. Each port gets at most 40% of the period outside the
slice, which leaves 20% for a path that runs straight from an input to an output.

========================  =========================================================
item                      value
========================  =========================================================
clock ``i_clk``           period 2500
input delay               max 1000, min 230, on every input but ``i_clk``
output delay              max 1000, min 0, on every output
input drive               ``BUFx2_ASAP7_75t_R``
output load               4 fF
reset ``i_rst_n``         ideal network before placement
exceptions                none
========================  =========================================================

The reset is synchronous and reaches every register, but gets its buffer tree only
in placement. Until then it is an ideal net, so the data pins are timed and the
unbuffered reset net is not. The timer of the layout ignores the ideal-net command
and times the reset with its port budget once the tree is built.

The ports are timed against the ideal edge of ``i_clk`` and the registers behind
them against the propagated clock tree. A neighbour on the same tree launches no
earlier than its own insertion delay plus its clock-to-output delay, so the minimum
input delay may be no larger than the smallest insertion a neighbour can have. We
take that insertion as 200 ps and the clock-to-output delay as 30 ps (the fastest
flop of the library gives 32 ps at the fast corner), which gives 230 ps.

The tree is fastest at the fast corner, and the layout times both corners with the
one set of constraints, so the value is taken there and is pessimistic at the slow
corner. The slice's own smallest insertion lies above 200 ps at both corners
(layout notes, section "Results"), and ``make pnr`` fails where it does not, so a
neighbour on a tree like the slice's meets the figure. Hold repair in the layout
pads the input paths to it, which at the slow corner covers the difference between
230 ps and the insertion of the registers behind the ports. ``make pnr`` reports
the input hold slack and the earliest output change per corner, and the layout
notes (section "Results") give the figures of the last run.

The outputs have a minimum delay of 0, so the layout checks only that an output
does not change before the clock edge. The earliest change it measures is given
in the interface specification, section "Port timing", as the hold that a
neighbour can count on. Synthesis reads the constraints at the slow corner only,
so neither minimum delay is used before the layout.

Size
----

Measured by the first ``make synth``. Section "Latest run" gives the cell and
register counts of the latest.

==========================  ===========  ===============
item                        count        area (um2)
==========================  ===========  ===============
cells, all                  287,615      235,616
registers                   62,034       18,090
``fakeram7_256x256``        64           176,121
``fakeregfile_128x64``      58           15,961
``fakeregfile_64x64``       14           3,211
``fakeregfile_32x46``       3            247
standard cells              287,476      40,077
==========================  ===========  ===============

The first run took 2 to 3 minutes on 4 threads and 1.5 GB of memory, so the
design is synthesized whole and not unit by unit. About a minute of that went to
the path reports of the failing registers.

Timing
------

Synthesis reports two views of the same netlist. In the first run:

* Its estimate of the laid-out design (placed wires, a clock tree of about 260 ps,
  which gives input paths that much more time) meets the clock with 2 ps to spare.
  The clock was reached, so synthesis did not fall back to a longer period.
* The netlist itself, timed with an ideal clock and wire loads by fan-out, misses
  the clock by up to 334 ps at 6,064 of 111,424 register and macro endpoints.
  The outputs all pass.

We take the second view as the result. A margin of 2 ps leaves nothing for
placement, skew or the macros, and the paths at the top of the estimate (the read
issue path into ``bzm_axi`` and the APB counters) fail in the netlist view as well.
Every path below is counted against the unit that captures it, so a path from the
MSHR file into the replay queue is charged to ``bzm_fair``.

===========  ===============  ================  ==================  =============
unit         worst slack      failing           endpoints           total negative
             (ps)             endpoints                             slack (ps)
===========  ===============  ================  ==================  =============
bzm_req      -134.7           81                15,024              -3,011
bzm_mshr     -35.5            2                 20,211              -68
bzm_scope    -164.3           437               1,834               -27,620
bzm_fair     +137.3           0                 4,622               0
bzm_data     -1.7             2                 63,823              -3
bzm_wb       -162.9           144               2,827               -7,053
bzm_axi      +153.2           0                 1,613               0
bzm_csr      +286.3           0                 2,119               0
outputs      +95.6            0                 976                 0
===========  ===============  ================  ==================  =============

The ``bzm_fair``, ``bzm_csr`` and ``bzm_axi`` rows are from later runs of
``make synth``, after these units were pipelined as described below. The
``bzm_req`` and ``bzm_mshr`` rows are from the run after superseding was built.
The other rows are from the first run.

The five worst paths of the first run were:

.. list-table::
   :header-rows: 1
   :widths: 4 18 26 8 44

   * - #
     - start
     - end
     - slack (ps)
     - logic
   * - 1
     - ``i_paddr[2]``
     - ``u_csr.merge_count_r[31]``
     - -334.2
     - APB write decode to the counter clear (fan-out 200), then the clear select and a
       32-bit increment, 33 cells
   * - 2
     - ``i_paddr[2]``
     - ``u_csr.wr_beat_count_r[58]``
     - -329.7
     - the same decode into the 59-bit beat counter, 29 cells
   * - 3
     - ``i_paddr[2]``
     - ``u_csr.wr_beat_count_r[57]``
     - -318.6
     - as path 2, 30 cells
   * - 4
     - ``u_fair.valid_r[29]``
     - ``u_fair.granted_r[30]``
     - -305.0
     - admission: waiters, group rotation, oldest waiter of the group by the age matrix,
       slot index encoded and decoded again, 42 cells
   * - 5
     - ``u_fair.valid_r[29]``
     - ``u_fair.granted_r[26]``
     - -305.0
     - as path 4

Failing paths and fixes
-----------------------

The 6,064 failing endpoints come from the five structures below, of which the T2
decision takes two rows. None of them can be fixed by constraints. The first two
change only one unit. The others change the T2 step of the microarchitecture notes (section "Pipeline timing")
and go through design review like the plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 8 54

   * - where
     - worst (ps)
     - bits
     - fix
   * - ``bzm_csr``, COUNTERS and WRITE STROBES: ``merge_count_r``,
       ``wr_beat_count_r``, ``alloc_count_r``, ``rd_err_count_r``,
       ``poison_count_r``, ``rd_beat_count_r``
     - -334.2
     - 198
     - Done. Writes, the counter clear included, are decoded in the setup phase and
       applied from flops in the access phase. ``i_events`` is registered at the
       unit input, and the clear selects zero behind the adders. The 59-bit beat
       counters carry into their upper 27 bits one cycle late, and a read adds the
       pending carry. Counters now see an event one cycle later (Registers section of
       the interface specification). Worst slack +286.3 ps by ``make synth``, into
       ``alloc_count_r``.
   * - ``bzm_fair``, ADMISSION: ``granted_r``, ``fired_r``, ``reserved_r``
     - -305.0
     - 37
     - Done. Admission takes two cycles. The first registers the next group in
       rotation that has waiters, and the second sets ``granted_r`` from a one-hot pick
       of that group's oldest waiter. The T2 result (``rq_update``) is registered and
       applied to the slots a cycle later, which removes the T2 paths into
       ``id_r``, ``line_r``, ``ahead_r``, ``older_r``, ``fired_r`` and
       ``free_count_r``. The order block forwards both updates, with the late T2
       signals at its last gates. The reservation returns from T2 are registered and
       subtracted in the next cycle. Worst slack +137.3 ps by ``make synth``, from
       the lowest empty slot through the push enables into ``id_r``. Use case 1 stays
       at 0.9496 (``make uc1``).
   * - T2 decision: ``bzm_mshr`` CAM STAGE 2 into ``bzm_req_decide`` and on into every
       T2 update (``bzm_mshr`` entry fields and target table, ``bzm_fair`` queue push,
       ``bzm_scope`` slots and write counts, ``bzm_wb`` order matrix, ``bzm_req``
       ``t2_entries_r``)
     - -202.5
     - 5,513
     - Done in ``bzm_mshr``. The CAM picks in T1 and ``o_t2`` leaves registers. A line
       has at most one merge-open entry per scope, so the merge and allocating
       candidates are gathered per scope with an OR. The other picks are trees of
       two-way selects that leave out the entry the walk frees in that cycle. The
       result is formed for each T2 command with the fill, issue and free of the
       cycle applied, and the late command valids only choose among them. The next
       free entry is a register, always the lowest free one. The free entry takes the
       allocation fields in every cycle, and a merge is written into its entry and
       the target table one cycle later, with the readers of those fields forwarded.
       Worst slack +30.5 ps by ``make synth``. Superseding first put the late
       allocation valid in front of each entry's close logic (-94 ps into
       ``closed_r``) and made the write-target fields of an allocation wait for
       the T2 outcome (-98 ps into ``wt_r``). A superseded entry is now left out
       of the open set by its own bit, and those fields come from the request
       alone, which gave +60.5 ps. After the later write buffer and AXI changes
       the same RTL gives -35.5 ps, from the T2 decision into
       ``u_slots.free_count_r``, where synthesis merged the two counts that the
       RTL forms ahead of the late take signal into an adder behind it. The slot
       list now keeps the count minus one and plus one in registers of their own,
       so the take only selects among three registers. The decision itself failed
       by up to 134.7 ps into ``u_req.t2_entries_r`` (81 endpoints), through the
       hold and the tag write of T2 forwarded into the request behind. The
       commands are now gated by the decide signal alone, because a hold comes
       only with a requeue, which issues none. That takes the late hold terms
       (the waiters of ``bzm_fair`` and the T1 tag compare) off every command and
       tag write. The decision also gives the tag write's way in one-hot form, so
       the forward into ``t2_entries_r`` no longer encodes and decodes the victim
       way. Worst slack of ``bzm_req`` +56.6 ps and of ``bzm_mshr`` +91.7 ps by
       ``make synth``. Use case 1 stays at 0.9498 (``make uc1``) and use case 5
       at 0.9813 (``make uc5``). A first attempt also loaded ``t2_entries_r`` from T1
       without waiting for the hold and kept T2's view in a second set of
       registers. It gave -164.0 ps, and -143.7 ps with the one-hot way, because
       the fill's tag update, which a superseding allocation of the same cycle
       cancels, then became the late path into both sets, so it was dropped.
   * - T2 decision, continued: ``bzm_wb`` AGE ORDER, ``ahead_r`` and ``older_r``
     - -76.5
     - 38
     - Done. The figures are from ``make synth`` on the RTL before the change (an
       earlier run gave -85.5 ps at 45 endpoints). The path ran from the T2 decision
       through the write buffer allocation (``i_alloc_valid``, and the victim line into
       the same-line compare) into the rows and columns of both matrices. The rows of
       free entries now take the valid entries in every cycle, a new entry's same-line
       row is formed from registers in the cycle after its allocation, and the columns
       of free entries are cleared, so the matrices load from registers alone. The first
       attempt let the readers of that cycle use the formed row, which put its line
       compare on the AW path (-212.0 ps into ``u_axi.u_write.awlen_r``). The second
       holds back the new entry's AW and any forward from its line for that cycle
       instead. Worst slack of ``bzm_wb`` +191.2 ps by ``make synth``, from ``i_rst_n``
       through the fill port handshake and the write buffer read port into
       ``rd_held_r``. ``bzm_axi`` is at +103.6 ps, from the T2 decision through the
       fetch sectors a merge adds into ``arlen_r``. Use case 1 stays at 0.9496
       (``make uc1``) and use case 5 at 0.9812 (``make uc5``).
   * - Read issue: ``bzm_mshr`` read-issue queue head through the line check of
       ``bzm_wb`` into the park queue and AR registers of ``bzm_axi``
       (``park_count_r``, ``park_q_r``, ``araddr_r``, ``arid_r``), and back into the
       queue's ``count_r`` and ``head_r``
     - -158.4
     - 293
     - Done. ``o_ar`` leaves registers in ``bzm_mshr``, loaded from the queue head, or
       from the allocation when the queue is empty, so an entry still reaches the
       handshake in the cycle after its allocation. Only sectors that a merge adds in
       the handshake cycle are ORed in after the register. ``bzm_axi`` checks a new
       read for its line alone and parks it when the line is in the write buffer. The
       parked head is kept in a register copy and checked with its sectors, and a
       registered priority flag keeps that check out of ``o_ar_ready``. Worst slack
       +153.2 ps by ``make synth``. Use case 1 stays at 0.9496 (``make uc1``), so the
       register costs no bandwidth.
   * - ``bzm_mshr`` walk queue and target slots: ``u_walk_queue.count_r``,
       ``u_slots.read_ptr_r``, ``u_slots.free_count_r``
     - -84.0
     - 23
     - Done. The queues keep their pointers with a lap bit and no count, and the slot
       list takes its new count from values formed ahead of the T2 decision. None of
       these endpoints fails in ``make synth``.

The fence engine was changed after the table above was first written:

* ``bzm_scope`` write counters (-188.7 ps, 192 bits). The path ran from
  ``i_req_id`` through the colour select and the three event decoders into the
  adder of every counter. The accept and both completion events are now
  registered with their requester and colour and reach the counters a cycle
  later. The release tests compare each count with the net decrement of its
  registered events, so they see the same counts as before (microarchitecture
  notes, section "Fence engine"). A first version that formed the zero test from
  the counter sum left -149.4 ps on the release slot path. With the compare, the
  counters no longer fail.

The last ``make synth SYNTH_THREADS=3``, on the RTL with both changes, gives 311,422
cells (63,825 registers) and these worst slacks: ``bzm_req`` +59.7, ``bzm_mshr``
+93.1, ``bzm_scope`` -85.8, ``bzm_fair`` +104.9, ``bzm_data`` +233.0, ``bzm_wb``
+167.4, ``bzm_axi`` +183.8, ``bzm_csr`` +427.1 and the ports +32.8 ps. Only the
fence engine fails, at 4 endpoints. All five worst paths start at the T2 fence
request in ``u_req.t1_r[97]`` and take about 1 ns to reach the fence engine:

=====  ============================  ==========  ======================================
#      end                           slack (ps)  logic
=====  ============================  ==========  ======================================
1      ``u_scope.epoch_r[15]``       -85.8       acquire accept, then the 16-bit epoch
                                                 increment, 42 cells
2      ``u_scope.epoch_r[14]``       -61.4       as path 1
3      ``u_scope.slot_r[7][7]``      -16.4       release decision and free slot into
                                                 the slot fields, 45 cells
4      ``u_scope.epoch_r[12]``       -6.0        as path 1
5      ``u_scope.epoch_r[13]``       +0.9        as path 1
=====  ============================  ==========  ======================================

These paths belong to the T2 decision and are not fixed. The epoch could add the
increment from a registered close one cycle later, which moves ``o_epoch`` and needs
a check against the acquire rules first.

Two paths from the request port are worth a fix in the same change, though one of
them passes. ``u_req.t1_r`` fails by 27 ps from ``i_req_addr`` through the region
look-up, and ``o_req_ready`` depends on ``i_req_op`` and ``i_req_mask`` through the
write-data-slot check (it passes by 96 ps, and by 3 ps in the layout estimate). A
register stage at the request port, ahead of arbitration, removes both. The
region look-up path moved widely between runs, because synthesis built each
compare against the region base and limit as a chain of about 17 cells. It failed
by 12.0 ps in one run with superseding, by 115.2 ps in a run of the RTL just
before superseding, and by 66.4 ps in a run made for the fixes above. The
compares are now formed in four parts of 9 bits and joined by part. The path
passed in the run before the port stage, where no endpoint of ``bzm_req`` was
below +15.3 ps. The port stage is now built (see Port paths). The region look-up
stays in the acceptance cycle and ends in the stage's own registers, so it keeps
its input budget but no longer passes the S0 selection.

Not covered here
----------------

* Hold is not timed at synthesis, and neither is the fast corner. Both are checked
  after layout (``make pnr``).
* The macros are timed from their Liberty files, which the platform provides for the
  typical corner only.
* The netlist of an earlier derated run had 3,910 nets over the slew limit and 50
  over the capacitance limit, which layout repair will fix. They lengthen some of
  the paths above.
