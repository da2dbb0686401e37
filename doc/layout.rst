Layout
======

The slice is laid out whole, at reduced sizes, for ASAP7 with the OpenROAD flow
scripts. The full slice (327,333 cells and 64 data macros in ``make synth``) is far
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
``RQ_ENTRIES``   32          8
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
  the macro kinds of the full slice under the platform's macro settings. Three
  arrays that are tiles at full size fall under 4,096 bits and become flops: the
  target table, its list of free slots and the replay queue payload.

The reduced slice is not under 40,000 cells (149,476 after synthesis, 32,576 of
them registers, against 327,333 and 65,744 at full size). The data path keeps
its full width, and its registers alone (the way outputs of the four banks, the
bank write stages, the response queue and the fill and write buffer staging)
come to nearly 12,000 of the 32,576 registers. A smaller layout would have to narrow the line
format, which would change the macros and the AXI port, so these sizes are the
smallest that keep every structure of the slice.

Flow
----

``make pnr`` runs these steps, each in ``build/pnr``:

#. Reduce the package and lint the reduced design.
#. Synthesize at the slow corner, with the inner stages kept for the
   equivalence check.
#. Run the flow from the netlist to the final layout, with the settings of
   ``pnr/config.mk`` and the constraints of ``syn/bzm_top.sdc``.
#. Report cells, area, worst setup and hold slack per corner and unrouted nets
   from the final database (``pnr/signoff.tcl``). Timing uses the extracted
   parasitics, or placement estimates, marked as such, where extraction refuses
   the layout.
#. Prove the routed netlist equal to the reduced RTL.
#. Check every figure (``pnr/check.py``), which fails on any miss and on any
   missing report, section or figure.

Steps 4 and 5 also run when the flow stops short, so that the check can report
what is there. The check was tried on an empty folder and on a sign-off report
with its routing section removed, and failed on both, naming each missing figure.

The flow runs at the slow (WC) and fast (BC) corners of the platform, and the
macros' Liberty files, which have one corner, are read at both. The reset reaches
every register of the netlist unbuffered, so it is left untimed from the
floorplan until the clock tree step (``pnr/reset_untimed.tcl`` and ``pnr/reset_timed.tcl``), and is timed
in full from there on. Hold is repaired by the flow's own timing repair after
the clock tree and after global routing.

Results
-------

Figures of ``make pnr`` at 2.5 ns, read by ``pnr/check.py``:

=================================  ==============  ==================================
figure                             target          measured
=================================  ==============  ==================================
standard cells                                     166,164 (149,476 after synthesis)
macros                                             62
standard cell area                                 22,580.6 um2
macro area                                         53,191.5 um2
die                                                462.17 x 462.17 um
worst setup slack, slow corner     at least 0      +116.0 ps (estimated)
worst hold slack, slow corner      at least 0      +63.0 ps (estimated)
worst setup slack, fast corner     at least 0      +314.9 ps (estimated)
worst hold slack, fast corner      at least 0      +3.9 ps (estimated)
router DRC violations              0               64
unrouted nets                      0               0 of 174,689
routed netlist equal to the RTL    proved          proved
=================================  ==============  ==================================

The table is the run on the tree before the request port stage, the bounded
clean walk and the superseding changes. ``make pnr`` was run twice more with
the same settings as those changes landed:

=========================================  =================  ============================
tree                                       router violations  other figures
=========================================  =================  ============================
with the port stage, walk bound and        123                every net routed; worst
superseding, before the write-target hold                     slack +562.3 ps setup and
                                                              +16.2 ps hold over both
                                                              corners (estimated);
                                                              routed netlist proved equal
this release (with the write-target hold)  546                detailed routing ends with
                                                              unrouted nets, so the flow
                                                              stops and no slack or
                                                              equivalence result is made
=========================================  =================  ============================

The violations of every run lie in the channels beside the macro pins, and the
router reports for the last run that its count stopped falling there. No third
floorplan was tried.

The layout misses on DRC. The violations lie in the channels beside the pin edges
of the tag slices (fakeregfile_128x64), where the 2 um halos of the platform
settings leave the router too little room. Two layouts were tried:

* Halos shared between neighbouring macros put the tag slices 2.1 um apart, and
  1,526 violations were left, nearly all at one such channel.
* Full halos on every side, with cells kept out of them (the settings in
  ``pnr/config.mk``), widened the channels to at least 4 um and left 64.

Because the routed layout still holds shorts, extraction refuses it and the final
report of the flow stops. The slacks above are therefore timed on the routed
database with parasitics estimated from placement, and the check counts that as a
miss too. After global routing, where the flow times the design over both corners
itself, the worst setup slack was +112.3 ps and the hold repair ended at
+5.8 ps.

The first layout showed that an input minimum delay of zero cannot hold. The
clock tree puts 330 to 670 ps of insertion delay at the slow corner in front of
the registers, while the ports are timed against the ideal clock, so 14,990
endpoints missed hold by up to 634 ps and the hold repair gave up after 38,091
buffers. The inputs now have a minimum delay of 30% of the period, as explained in
the constraints, and the hold repair of the later layouts needed 57 buffers after
the clock tree and 1,572 after global routing.

Run time
--------

``make pnr`` runs outside the per-landing CI. With the default ``PNR_CORES=3``,
on a machine whose eight cores other jobs were sharing, one run took 29 minutes
from start to the check:

=======================================  ==========
step                                     minutes
=======================================  ==========
package reduction, lint and synthesis    3.2
floorplan and macro placement            2.6
global placement and resizing            3.3
detailed placement                       1.0
clock tree and its timing repair         2.8
global route and its timing repair       2.2
detailed route                           5.0
fill and final report                    1.4
sign-off report                          1.3
equivalence of the routed netlist        4.6
=======================================  ==========

The flow alone (from the floorplan to the final report) took 20 minutes and at
most 3.3 GB of memory. Two runs on the same tree gave the same figures, and
the check failed both on the misses above.
