Atomic unit synthesis and timing
================================

The unit is synthesized whole by ``make amo-synth``, at full size, for ASAP7 at the
slow corner, against its one clock of 2.5 ns (400 MHz), with the port budgets of
``syn/bzm_amo_top.sdc``. The clock is the requirement's figure and is never
relaxed to make a path pass.

Latest run
----------

The last ``make amo-synth SYNTH_THREADS=2`` on the integrated unit as it stands
(all seven blocks, 32 far request entries) gives 438,222 cells (89,162
registers) and an area of 63,483 um2. The layout estimate of the run meets the
clock with 26 ps to spare, on a path from ``u_hold.retry_r`` into
``u_buf.clean_req_r``. Timed as it stands (netlist view), three blocks fail, so
the clock is not met there:

=========  ===========  =================  ======================================
block      worst (ps)   failing endpoints  worst endpoint
=========  ===========  =================  ======================================
u_in       +228.3       0                  ``staged_r``
u_hold     +111.0       0                  ``before_r``
u_buf      +125.4       0                  ``clean_req_r``
u_alu      -385.5       515                ``w_wr`` (result register)
u_far      -30.0        26                 ``wdata_r``
u_down     -11.9        50                 ``out_r`` (output queue)
u_csr      +474.2       0                  ``err_status_r``
ports      +340.3       0                  ``o_dn_req_addr``
=========  ===========  =================  ======================================

The five worst paths of the run:

=  ==========================================  ========================  ==========  =====
#  start                                       end                       slack (ps)  cells
=  ==========================================  ========================  ==========  =====
1  ``u_alu.g_fadd[0].u_fadd.stage_q[0]``       ``u_alu.w_wr[30]``        -385.5      45
2  ``u_alu.g_fadd[0].u_fadd.stage_q[0]``       ``u_alu.w_wr[28]``        -381.7      44
3  ``u_alu.g_fadd[0].u_fadd.stage_q[0]``       ``u_alu.w_wr[27]``        -378.2      44
4  ``u_alu.g_fadd[3].u_fadd.stage_q[0]``       ``u_alu.w_wr[126]``       -352.8      46
5  ``u_alu.g_fadd[0].u_fadd.stage_q[0]``       ``u_alu.w_wr[29]``        -349.2      44
=  ==========================================  ========================  ==========  =====

The five paths are one structure: the second stage of the F32 adder of a lane
(normalize and round, a chain of full adders) into the forwarding select of the
ALU's result register, with high fan-out at the first stage's register and at
the select. ``u_far`` fails on a path from its request entries' slot register
(``req_slot_r``) through the choice of the next lane into the W data register,
and ``u_down`` on a path from the slice's answer tag (port ``i_dn_rsp_tag``,
with its 1 ns input budget) through the tag pool lookup into the output queue's
data. None of these has been pipelined yet, so each stands as a miss with the
figure above.

Earlier runs
------------

* The run before, on the same blocks before the last fixes of the hold stage,
  the slice side and the far counter event, gave 435,945 cells, area 63,368 um2,
  layout estimate met by 91 ps, and in the netlist view ``u_alu`` at -261.4 ps
  (434 endpoints), ``u_far`` at -122.1 ps and ``u_down`` at -32.2 ps. The ALU
  did not change between the two runs, so its figure moves by about 120 ps from
  one synthesis to the next.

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
