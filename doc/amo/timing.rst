Atomic unit synthesis and timing
================================

The unit is synthesized whole by ``make amo-synth``, at full size, for ASAP7 at the
slow corner, against its one clock of 2.5 ns (400 MHz), with the port budgets of
``syn/bzm_amo_top.sdc``. The clock is the requirement's figure and is never
relaxed to make a path pass.

Latest run
----------

Synthesis builds every operator only as fast as its own layout estimate asks,
and that estimate counts on the buffers that repair adds in layout. The netlist
view times the same paths by fan-out before any repair, so it used to miss by
some percent on the long F32 paths while the estimate met. The unit's synthesis
targets therefore set a derate of 0.08 on the estimate (``AMO_SYNTH_DERATE``),
which makes synthesis build for paths 8% longer than it estimates. The clock
stays 2.5 ns and every slack below is timed against it.

The last ``make amo-synth SYNTH_THREADS=2`` on the unit as merged with the slice's
current package (all seven blocks, 40 far request entries, the F32 adder with its
compound sum) gives 492,000 cells (103,762 registers) and an area of
71,315 um2. The layout estimate meets the clock with 25 ps to spare, on a path
from ``u_hold.retry_r`` into ``u_buf.clean_req_r``. The netlist view meets the
clock in every block:

=========  ===========  =================  ======================================
block      worst (ps)   failing endpoints  worst endpoint
=========  ===========  =================  ======================================
u_in       +239.7       0                  ``staged_r``
u_hold     +394.7       0                  ``index_r``
u_buf      +251.0       0                  ``u_pick.write_entry_r``
u_alu      +48.2        0                  ``w_wr`` (result register)
u_far      +184.3       0                  ``queue_lane_r``
u_down     +207.6       0                  ``out_r`` (output queue)
u_csr      +474.8       0                  ``regions_r``
ports      +552.5       0                  ``o_dn_req_tag``
=========  ===========  =================  ======================================

The five worst paths of the run:

=  ==========================================  ========================  ==========  =====
#  start                                       end                       slack (ps)  cells
=  ==========================================  ========================  ==========  =====
1  ``u_alu.g_fadd[7].u_fadd.stage_q[3]``       ``u_alu.w_wr[253]``       +48.2       38
2  ``u_alu.g_fadd[0].u_fadd.stage_q[1]``       ``u_alu.w_wr[30]``        +77.2       36
3  ``u_alu.g_fadd[5].u_fadd.stage_q[0]``       ``u_alu.w_wr[187]``       +81.5       41
4  ``u_alu.g_fadd[7].u_fadd.stage_q[3]``       ``u_alu.w_wr[254]``       +83.2       37
5  ``u_alu.g_fadd[8].u_fadd.stage_q[3]``       ``u_alu.w_wr[286]``       +95.8       39
=  ==========================================  ========================  ==========  =====

All five are the F32 second stage: the 28-bit sum, the choice of placement and
the select into the result register. Synthesis still builds the sum as a chain
of full adders, because it fits in the time left. An earlier run of the same
ALU on its own branch, with the far engine before its last pipelining, gave
505,117 cells, +25.9 ps worst in ``u_alu`` on the path from the buffer's L2
register into the F32 first stage, and an estimate met by 6 ps.

The ALU alone (``make amo-alu-synth``) gave these figures in the netlist view
for the versions we tried, with the ALU's own port budgets:

===============================================  ======  ========================
version                                          derate  worst (ps)
===============================================  ======  ========================
adder before the compound sum                    0       -137.8
adder before the compound sum                    0.05    -84.8
compound sum                                     0       -117.8
compound sum, the package's adders as operators  0       -186.3 (F32 first stage)
compound sum                                     0.05    -5.1
compound sum                                     0.08    +8.5
===============================================  ======  ========================

The runs with a derate above 0 were made with the synthesis script changed by
hand before the make variable existed. Runs of similar RTL move by tens of
picoseconds, so single runs do not rank the two changes apart. Only the two
together met the clock in these runs.

Earlier runs
------------

The runs on the integrated unit before the latest, oldest first:

* 16 far request entries, the ALU before its adder rework: 330,199 cells, area
  48,152 um2, layout estimate met by 26 ps, netlist view ``u_alu`` at -194.6 ps
  (371 endpoints), every other block passing.
* The reworked adder and unique write tags, still 16 entries: 335,245 cells, area
  48,454 um2, layout estimate met by 89 ps, netlist view ``u_alu`` at -291.6 ps,
  ``u_far`` at -43.4 ps and ``u_down`` at -71.2 ps.
* 32 entries: 435,945 cells, area 63,368 um2, layout estimate met by 91 ps,
  netlist view ``u_alu`` at -261.4 ps, ``u_far`` at -122.1 ps and ``u_down`` at
  -32.2 ps.
* 32 entries with the last fixes of the hold stage, the slice side and the far
  counter event: 438,222 cells, area 63,483 um2, layout estimate met by 26 ps,
  netlist view ``u_alu`` at -385.5 ps (515 endpoints), ``u_far`` at -30.0 ps (from
  ``req_slot_r`` through the choice of the next lane into ``wdata_r``) and
  ``u_down`` at -11.9 ps (from the answer tag port ``i_dn_rsp_tag`` through the
  tag pool lookup into the output queue).
* 40 entries, the F32 adder with placements rounded at once and a tree count of
  leading zeros (before the leading zero anticipation), no derate: 502,551 cells (102,278 registers), area 72,370 um2,
  layout estimate met by 73 ps, netlist view ``u_alu`` at -297.6 ps (408
  endpoints, all through the F32 second stage into the result register), every
  other block passing.

The ALU did not change from the second of these runs to the fourth, so its figure moves by up to
about 120 ps from one synthesis to the next. The far request entries cost most
of the growth: 16 to 32 added about 100,000 cells and 15,000 um2, and 32 to 40
about 64,000 cells and 8,900 um2, nearly all of it in the entries' operand,
compare and result registers. The far target of 32 outstanding atomics needs
them for single-lane atomics.
