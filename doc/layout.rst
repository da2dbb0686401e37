Layout
======

The slice is laid out whole, at reduced sizes, for ASAP7 with the OpenROAD flow
scripts. The full slice (354,530 cells and 64 data macros in ``make synth``) is far
past the 40,000 cells up to which a block is laid out as it ships, so ``make pnr``
lays out the same top level with a smaller package. Every unit and every
connection between units is placed and routed, and the RTL is the shipped RTL.

Reduced sizes
-------------

The sizes are set in ``pnr/pnr.mk`` and applied to a copy of ``bzm_pkg`` in the
build folder by the size reduction that the formal proofs use. Widths that follow
a count are set with it.

===============  ==========  ==========  ============================================
parameter        full size   layout      kept or reduced because
===============  ==========  ==========  ============================================
``SETS``         256         256         each data macro stays a whole
                                         fakeram7_256x256 and each tag slice two
                                         fakeregfile_128x64, as at full size
``WAYS``         16          4           16 data macros instead of 64, and the PLRU
                                         tree keeps two levels
``ENTRIES``      128         64          the fill buffer and the write-target masks
                                         stay on fakeregfile tiles, as at full size
``TARGETS``      512         64          one target slot per entry
``FENCES``       16          4           every fence slot keeps its counter and wait
                                         mask bit
``WB_ENTRIES``   16          4
``WDB_ENTRIES``  64          16          the write data buffer stays on tiles
``RQ_ENTRIES``   35          8
``REQUESTERS``   64          16          one requester per group
``FWT_ENTRIES``  16          4
``AXI_ID_W``     7           6           the read id is the entry number
===============  ==========  ==========  ============================================

Everything else keeps its full value: the 48-bit address and 41-bit line with
their 33-bit tags, the 16-bit epoch, the 256-bit sector, 512-bit chunk and
256-bit AXI data, the 16 groups of the fairness scheme, the eight regions and the
counter widths. The package sizes were accepted by Verilator's lint with
``-Wall``, which ``make pnr`` runs on the reduced copy before synthesis. No
simulation was run at these sizes.

Why it stands for the full slice
--------------------------------

* Each pipeline stage has the same logic in the same order. The tag and CAM
  compares are as wide as at full size, and so are the epoch compare of T1, the
  region lookup behind the request port and the data path.
* The request port path to ``o_req_ready`` and the T1 to T2 paths, which set the
  worst slack of ``make synth``, keep their widths. The selects over ways and
  entries lose levels of their trees (two of four for the ways, one of seven for
  the entries), so the reduced layout is not a timing proof of the full size,
  which ``make synth`` times.
* The data array stays on fakeram7_256x256 and the tag array on
  fakeregfile_128x64, and the fill buffer, write-target masks, write data buffer
  and write buffer data stay on fakeregfile tiles, so the layout places and routes
  the macro kinds of the full slice, with the platform's pins and timing. Three
  arrays that are tiles at full size fall under 4,096 bits and become flops: the
  target table, its list of free slots and the replay queue payload.

The reduced slice is not under 40,000 cells (163,146 after synthesis in the
``make pnr`` run of section "Results", against 354,530 at full size; 158,394 with
34,562 registers on an earlier tree, against 341,178 and 68,341). The data path keeps
its full width, and its registers alone (the way outputs of the four banks, the
bank write stages, the response queue and the fill and write buffer staging)
come to nearly 12,000 of the registers. A smaller layout would have to narrow the line
format, which would change the macros and the AXI port, so these sizes are the
smallest that keep every structure of the slice.

Floorplan
---------

The die is 500 um square with a 10 um margin around the core. Every macro has
its signal pins on one long edge, on M4, and blocks M1 to M4 over its area, so
wires can cross a macro on M5 to M7 only. The macros are placed by
``pnr/macro_place.tcl`` rather than by the macro placer:

* The 16 data macros stand in two spines of two columns each. The columns of a
  spine are placed back to back, and the left one keeps the platform
  orientation (pins on its left edge) while the right one is mirrored, so both pin
  edges face open core. Banks 0 and 1 form the left spine and banks 2 and 3 the
  right one, with the two tag slices of each way on top of its bank's column.
* The fill buffer tiles, the write-target mask tiles, the write data buffer and
  the write buffer data stand in one column at each edge of the core, with their
  pins facing inwards.
* The free core width is split into channels of 16, 82, 132, 82 and 16 um from
  left to right. Pin edges face each other only across the 82 um channels, and
  the middle of the core holds no macro, so the wires that cross the slice there
  keep every layer.
* Each macro is snapped so that its pins lie on the M4 tracks. A check of the
  floorplan found every one of the 16,724 macro signal pins on a track.

The tag slices (fakeregfile_128x64) are read from a copy of their abstract with
the M4 blockage widened to the whole macro, as the data macros have it
(``pnr/block_macro.py``, run by ``make pnr``). The platform's abstract leaves M4
open for 0.1 um between the pins and the blockage, with the M4 supply pins
starting 0.048 um from the edge. The violations left at the tag slices lay in
that strip, at the pins next to a supply pin, and the router named them pins
hemmed in by obstructions or supply wires. The one such pin whose wiring we read
had a via dropped onto it and an M4 patch reaching 0.07 um into the strip.
Blocking the strip makes the router reach each pin along M4 from outside the
macro, as it does for the data macros. The change removes routing room only, and
the macro's pins and timing are those of the platform.

After the clock tree the cells fill 15% of the rows. The global placement
density is 0.50, and the global route ends with 811 of its gcells over capacity,
762 of them on M6. All but 8 of the 799 places in its congestion report lie within
4 um of a pin edge of the data spines, where the horizontal wires that cross a
spine gather. Detailed routing clears them.

Flow
----

``make pnr`` runs these steps, each in ``build/pnr``:

#. Reduce the package and lint the reduced design.
#. Synthesize at the slow corner, with the inner stages kept for the
   equivalence check.
#. Write the widened abstract of the tag slices and run the flow from the
   netlist to the final layout, with the settings of ``pnr/config.mk`` and the
   constraints of ``syn/bzm_top.sdc``.
#. Report cells, area, worst setup and hold slack per corner and unrouted nets
   from the final database (``pnr/signoff.tcl``). Timing uses the parasitics
   extracted by the flow's final report, or placement estimates, marked as such,
   where extraction refuses the layout.
#. Prove the routed netlist equal to the reduced RTL.
#. Check every figure (``pnr/check.py``), which fails on any miss and on any
   missing report, section or figure.

Steps 4 and 5 also run when the flow stops short, so that the check can report
what is there. The check was tried on an empty folder and on a sign-off report
with its routing section removed, and failed on both, naming each missing figure.
It takes the violation count from the router's log and fails where the DRC report
holds another count, which it did on an earlier route log with an emptied report.

The flow runs at the slow (WC) and fast (BC) corners of the platform, and the
macros' Liberty files, which have one corner, are read at both. The reset reaches
every register of the netlist unbuffered, so it is left untimed from the
floorplan until the clock tree step (``pnr/reset_untimed.tcl`` and
``pnr/reset_timed.tcl``), and is timed in full from there on. Hold is repaired by
the flow's own timing repair after the clock tree and after global routing, to a
margin of 0 and with no limit on the buffers it adds.

The inputs have a minimum delay of 230 ps, the earliest launch of a neighbour on
the same clock tree (timing notes, section "Constraints"). The layout reads one
set of constraints for both corners, so the figure is taken at the fast corner.
At the slow corner the registers behind the inputs see the clock 462 to 537 ps
after the edge, so hold repair pads the input paths by up to about 310 ps there.
That takes most of the hold buffers of the run below.

The clock tree is built with a skew limit of 60 ps (``CTS_ARGS`` in
``pnr/config.mk``), because the inputs' minimum delay counts on the smallest
insertion of the tree. Without the limit the tree builder and timing repair
spend up to a tenth of the period on skew, and a layout of the same RTL put a tag
slice's clock 187 ps ahead of the latest register at the fast corner.
``pnr/check.py`` fails a layout whose smallest insertion at either corner lies
below the neighbour's insertion of the constraints (200 ps).

Results
-------

Figures of ``make pnr`` at 2.5 ns, read by ``pnr/check.py``, for the RTL of this
release (with the acquire admission without a place, the merge mode taken at
acceptance and the registered successor redirect of the MSHR file), run on
commit 829595c. The commits after it change documents only:

=================================  ==============  ==========================
figure                             target          829595c
=================================  ==============  ==========================
standard cells                                     206,223 (163,146 after
                                                   synthesis)
macros                                             62
standard cell area                                 26,959.5 um2
macro area                                         53,191.5 um2
die                                                500 x 500 um
parasitics of the slacks           extracted       extracted
worst setup slack, slow corner     at least 0      +115.2 ps
worst hold slack, slow corner      at least 0      +40.9 ps
worst setup slack, fast corner     at least 0      +624.2 ps
worst hold slack, fast corner      at least 0      +15.6 ps
clock insertion, slow corner       at least 200    502.8 to 613.1 ps
clock insertion, fast corner       at least 200    293.1 to 369.4 ps
worst input hold slack, slow       at least 0      +51.3 ps
worst input hold slack, fast       at least 0      +90.0 ps
earliest output change, slow                       645.5 ps
earliest output change, fast                       363.5 ps
router DRC violations              0               0
unrouted nets                      0               0 of 215,051
routed netlist equal to the RTL    proved          proved
=================================  ==============  ==========================

The run before, on commit acfc71c, gave 203,611 cells (162,777 after
synthesis), +85.0 ps and +43.3 ps of setup and hold slack at the slow corner,
+481.2 ps and +7.0 ps at the fast corner, insertions of 461.5 to 536.8 and
266.1 to 328.1 ps, and 0 of 212,445 nets unrouted with no violation.
The same constraints and settings gave, on a tree with the larger replay queue
but without the change for drops, +119.2 ps and +47.6 ps of setup and hold
slack at the slow corner and +688.4 ps and +15.0 ps at the fast corner, and on
a tree with the replay queue still at 32 places +61.7 ps and +60.4 ps, and
+594.4 ps and +14.6 ps. Both had every net routed, no violation and the routed
netlist proved equal, so the figures move by tens of picoseconds from one
netlist to the next.

The clock insertion is the smallest and largest latency from ``i_clk`` to a
register or macro clock pin, and its lower end must not fall below the
neighbour's insertion of the constraints. The input hold slack is that of the
paths from the inputs against their minimum delay of 230 ps. The earliest output
change counts from the clock edge at ``i_clk`` and is the hold that a neighbour
capturing an output can rely on (interface specification, section "Port timing").

In the run on commit 829595c the tree builder reports 580.8 to 593.9 ps of
insertion and 13.1 ps of skew at the slow corner by the placement estimate. The
hold repair found 3,856 endpoints below 0 after the clock tree and added 13,966
buffers, and found 1,557 after global routing and added 6,171 more. In the run
on commit acfc71c the worst hold path before repair was -290.0 ps at the request
port stage, and the worst setup path at the slow corner ran from
``u_wb.rd_idx_r`` through the select of the write data into ``o_wdata``, which
fans out to 256 outputs. These two were not read for the later run.

The platform's fast-corner library of the simple cells has a third timing group
from A to Y in XOR2 and XNOR2 (non-unate) beside the two that the slow library
has. The timer passes that group by with a warning at every step, so these arcs
are timed at the fast corner with the groups that both libraries share. We have
not measured what the group left out would change.

The equivalence checker proves the routed netlist equal to the reduced RTL with
the 62 macros compared at their pins, registers matched freely and the RTL's
open values (x defaults, full and parallel cases) taken as don't cares.

Earlier layouts
---------------

The layouts before this floorplan left the macros to the macro placer, with 2 um
halos. The best of them, on an earlier tree, routed every net with 64 violations
beside the pin edges of the tag slices, a later tree left 123, and the tree of
the table above stopped with 546 violations and unrouted nets beside the macro
pins. None of them gave a slack from extracted parasitics. With explicit
placement, on the tree of the table above:

====================================  =============  ==================  ==============
floorplan                             gcells over    router violations   where
                                      capacity
====================================  =============  ==================  ==============
data spines at the sides, tile        6,728          1,646 after four    the tag slices
columns and tag slices in two spines  (6,224 on M6)  iterations, run     in the middle
in the middle                                        stopped             spine
tile columns at the core edges, tag   728            1,385 at the end    the tag slice
slices on the data spines                            (8 iterations, no   pins (541 of
                                                     longer falling)     the last 592)
the same, tag slices with M4 blocked  788            0                   none
====================================  =============  ==================  ==============

The first floorplan put two narrow columns of tiles across the middle of the
core, where most wires cross the slice, and M6 was the only horizontal layer over
them. Moving the tiles to the core edges took nine tenths of the overflow away,
and the violations that were left lay at the pins of the tag slices, as before.
With the strip blocked (see Floorplan) the router cleared every violation by its
sixth iteration (16,707 after the first routing, 96 after the fifth).

Run time
--------

``make pnr`` runs outside the per-landing CI. With ``PNR_CORES=3``, on a machine
whose eight cores a synthesis run, the protocol models and testbench builds were
sharing, the run of the table above took 24 minutes from start to the check:

=======================================  ==========
step                                     minutes
=======================================  ==========
package reduction, lint and synthesis    1.1
floorplan and macro placement            0.4
global placement and resizing            2.9
detailed placement                       1.6
clock tree and its timing repair         3.5
global route and its timing repair       3.9
detailed route                           4.1
fill and final report                    3.0
sign-off report and equivalence          3.3
=======================================  ==========
