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

The last ``make amo-synth`` was run on the unit with the far engine's CNT_FAR
event taken from the load of the AW register and its CNT_FAR_ERR event from the
B and R match, which the register file adds without its entry register (all
seven blocks, 40 far request entries). It gives 494,982 cells (103,852
registers) and an area of 71,459 um2. The layout estimate meets the clock with
48 ps to spare, on the path from ``u_hold.retry_r`` into ``u_buf.clean_req_r``.
The netlist view meets the clock in every block:

=========  ===========  =================  ======================================
block      worst (ps)   failing endpoints  worst endpoint
=========  ===========  =================  ======================================
u_in       +306.4       0                  ``step_r``
u_hold     +373.0       0                  ``index_r``
u_buf      +261.0       0                  ``writes_r``
u_alu      +64.6        0                  ``w_wr`` (result register)
u_far      +141.0       0                  ``slot_state_r``
u_down     +230.1       0                  ``out_r`` (output queue)
u_csr      +199.4       0                  ``count_r`` (CNT_FAR_ERR)
ports      +551.4       0                  ``o_dn_req_tag``
=========  ===========  =================  ======================================

The five worst paths of the run:

=  ==========================================  ========================  ==========
#  start                                       end                       slack (ps)
=  ==========================================  ========================  ==========
1  ``u_alu.g_fadd[0].u_fadd.stage_q[2]``       ``u_alu.w_wr[2]``         +64.6
2  ``u_alu.g_fadd[8].u_fadd.stage_q[3]``       ``u_alu.w_wr[285]``       +81.7
3  ``u_alu.g_fadd[12].u_fadd.stage_q[0]``      ``u_alu.w_wr[412]``       +87.1
4  ``u_alu.g_fadd[9].u_fadd.stage_q[0]``       ``u_alu.w_wr[315]``       +101.3
5  ``u_alu.g_fadd[9].u_fadd.stage_q[0]``       ``u_alu.w_wr[317]``       +102.1
=  ==========================================  ========================  ==========

All five are the F32 second stage, from the stage register through the 28-bit
sum, which synthesis builds as a chain of full adders, and the choice of
placement into the result register. The leading-zero guess and its
normalization shift, which ended an earlier run, are not among them.

The worst path of ``u_csr`` ends in CNT_FAR_ERR. It starts at the far engine's
registered B ID and runs through the match of the transaction table and the
error event into the 32-bit counter. The worst of ``u_far`` starts at the
answer tag port ``i_dn_rsp_tag`` and runs through the drop answer into the slot
state, away from the counter events. The ALU did not change since the run
before it, which gave 498,512 cells, +85.4 ps in the netlist view and 33 ps by
the estimate, so its worst path moved by about 20 ps with the rest of the
netlist.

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

The last of these was also run with the unit's 40% budget on every port
(``make amo-alu-synth AMO_ALU_SDC=syn/bzm_amo_top.sdc``): -35.5 ps at 10
endpoints in the F32 first stage, with the layout estimate missing by 3 ps on an
input to ``o_ready``. That case is a bound only, because inside the unit the
operation comes from the buffer's L2 register. With the ALU's own budgets its
second stage had +64.7 ps. These ALU-alone runs came before the one-hot
correction of the leading-zero guess and the byte select of the F32 sum, and
have not been repeated.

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
* The same with the compound sum and the derate of 0.08: 492,000 cells (103,762
  registers), area 71,315 um2, layout estimate met by 25 ps, netlist view
  ``u_alu`` at +48.2 ps and every block passing, ``u_far`` at +184.3 ps.
* With the hold queue's failed-fetch marks per chunk, the plain DIE release
  offered at once and the far engine's pending count from AW to the last
  response: 494,826 cells (103,795 registers), area 71,453 um2, layout estimate
  met by 18 ps, netlist view ``u_alu`` at +82.9 ps and every block passing.
* After a later change outside the ALU: 496,895 cells (103,795 registers), area
  71,697 um2, layout estimate met by 8 ps, netlist view ``u_alu`` at -58.7 ps
  (3 endpoints, exponent bits of one F32 lane, from the larger significand
  through the leading-zero guess, the normalization shift and the guess's
  correction, over nets of 28 to 48 loads), every other block passing.
* The F32 adder's leading-zero guess corrected from its one-hot place, the zero
  sum told from the registered operands and the F32 sum placed by a byte select
  of its own, with the hold queue's marking of atomics behind a failed fetch not
  yet narrowed: 496,671 cells, layout estimate met by 9 ps, netlist view
  ``u_alu`` at +105.1 ps through the F32 second stage.
* The same with the narrowed marking and the far engine's pending count given
  to the registers in the cycle it describes: 498,512 cells (103,853
  registers), area 71,830 um2, layout estimate met by 33 ps, netlist view
  ``u_alu`` at +85.4 ps, ``u_far`` at +297.5 ps and ``u_csr`` at +224.2 ps,
  every block passing.

The ALU did not change from the second of these runs to the fourth, nor
between the last two, so its figure moves by up to about 140 ps from one
synthesis to the next. The far request entries cost most
of the growth: 16 to 32 added about 100,000 cells and 15,000 um2, and 32 to 40
about 64,000 cells and 8,900 um2, nearly all of it in the entries' operand,
compare and result registers. The far target of 32 outstanding atomics needs
them for single-lane atomics.

Constraints
-----------

The unit is constrained as the slice is, and its neighbours (the requesters, the
slice, APB and the AXI interconnect) run on the same clock tree. All values are in
picoseconds.

=====================  ==========================================================
item                   value
=====================  ==========================================================
clock ``i_clk``        period 2500
input delay            max 1000, min 230, on every input but ``i_clk``
output delay           max 1000, min 0, on every output
input drive            ``BUFx2_ASAP7_75t_R``
output load            4 fF
reset ``i_rst_n``      ideal network in synthesis
=====================  ==========================================================

The minimum input delay is the earliest launch of a neighbour on the same tree:
its insertion delay, taken as 200 ps, plus a clock-to-output delay of 30 ps. The
unit has not been laid out, so both figures are the slice's, taken at the fast
corner (Synthesis and timing, section "Constraints"). Synthesis times setup only,
so the unit's minimum delays are not checked yet, and its input hold requirement
holds only once a layout of the unit meets hold against them.

The ALU alone (``make amo-alu-synth``) takes its operation inputs from the chunk
buffer's L2 register and RAM inside the unit, with a maximum delay of 300 ps,
and ``i_rsp_ready`` and the outputs keep the unit's 1000 ps. Its minimum input
delay is the same 230 ps, because the earliest of those sources is a flop on the
same tree, and the RAM's read is slower.
