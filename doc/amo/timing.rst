Atomic unit synthesis and timing
================================

The unit is synthesized whole by ``make amo-synth``, at full size, for ASAP7 at the
slow corner, against its one clock of 2.5 ns (400 MHz), with the port budgets of
``syn/bzm_amo_top.sdc``. The clock is the requirement's figure and is never
relaxed to make a path pass.

Latest run
----------

The last ``make amo-synth SYNTH_THREADS=2`` on the integrated unit (all seven
blocks, 32 far request entries) gives 435,945 cells (89,194 registers) and an
area of 63,368 um2. The layout estimate of the run meets the clock with 91 ps to
spare, on a path from ``u_hold.retry_r`` into ``u_far.ready_r``. Timed as it
stands (netlist view), three blocks fail, so the clock is not met there:

=========  ===========  =================  ======================================
block      worst (ps)   failing endpoints  worst endpoint
=========  ===========  =================  ======================================
u_in       +322.8       0                  ``step_r``
u_hold     +217.2       0                  ``older_r``
u_buf      +257.0       0                  ``fetch_r``
u_alu      -261.4       434                ``w_wr`` (result register)
u_far      -122.1       490                ``wdata_r``
u_down     -32.2        296                ``out_r`` (output queue)
u_csr      +461.8       0                  ``write_region_r``
ports      +396.4       0                  ``o_dn_req_tag``
=========  ===========  =================  ======================================

The five worst paths of the run:

=  ==========================================  ========================  ==========  =====
#  start                                       end                       slack (ps)  cells
=  ==========================================  ========================  ==========  =====
1  ``u_alu.g_fadd[13].u_fadd.stage_q[0]``      ``u_alu.w_wr[422]``       -261.4      40
2  ``u_alu.g_fadd[13].u_fadd.stage_q[0]``      ``u_alu.w_wr[445]``       -260.8      40
3  ``u_alu.g_fadd[13].u_fadd.stage_q[0]``      ``u_alu.w_wr[423]``       -253.2      40
4  ``u_alu.g_fadd[13].u_fadd.stage_q[0]``      ``u_alu.w_wr[441]``       -244.5      40
5  ``u_alu.g_fadd[13].u_fadd.stage_q[0]``      ``u_alu.w_wr[435]``       -241.9      40
=  ==========================================  ========================  ==========  =====

The five paths are bits of one path: the second stage of the F32 adder of lane
13 (normalize and round, a chain of full adders) into the forwarding select of
the ALU's result register. The first stage's register drives 30 loads, and the
round's carry and the select fan out to 25 to 30 loads at the end. ``u_far``
fails on a path from its request entries' slot register (``req_slot_r``) through
the choice of the next lane into the W data register, and ``u_down`` on a path
from the slice's answer tag (port ``i_dn_rsp_tag``, with its 1 ns input budget)
through the tag pool lookup into the output queue's data. None of these has been
pipelined yet, so each stands as a miss with the figure above.

Earlier runs
------------

* The first run on the integrated unit (with 16 far request entries and the ALU
  before its adder rework) gave 330,199 cells, area 48,152 um2, layout estimate
  met by 26 ps, and in the netlist view ``u_alu`` at -194.6 ps (371 endpoints);
  every other block passed.
* The second run (with the ALU's reworked adder and unique write tags, still 16
  far request entries) gave 335,245 cells, area 48,454 um2, layout estimate met by
  89 ps, and in the netlist view ``u_alu`` at -291.6 ps, ``u_far`` at -43.4 ps and
  ``u_down`` at -71.2 ps.

Doubling the far request entries from 16 to 32, which the far target of 32
outstanding atomics needs for single-lane atomics, added about 100,000 cells and
15,000 um2, nearly all of it in the entries' operand, compare and result
registers.
