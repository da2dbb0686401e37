Atomic unit synthesis and timing
================================

The unit is synthesized whole by ``make amo-synth``, at full size, for ASAP7 at the
slow corner, against its one clock of 2.5 ns (400 MHz), with the port budgets of
``syn/bzm_amo_top.sdc``. The clock is the requirement's figure and is never
relaxed to make a path pass.

Latest run
----------

The last ``make amo-synth SYNTH_THREADS=2`` on the integrated unit as it stands
(all seven blocks, 40 far request entries, with the slice's current package)
gives 502,551 cells (102,278 registers) and an area of 72,370 um2. The layout
estimate of the run meets the clock with 73 ps to spare, on a path from the
buffer's L2 register into the ALU's first stage. Timed as it stands (netlist
view), one block fails, so the clock is not met there:

=========  ===========  =================  ======================================
block      worst (ps)   failing endpoints  worst endpoint
=========  ===========  =================  ======================================
u_in       +239.4       0                  ``staged_r``
u_hold     +186.8       0                  ``older_r``
u_buf      +158.3       0                  ``u_pick.write_entry_r``
u_alu      -297.6       408                ``w_wr`` (result register)
u_far      +79.6        0                  ``wdata_r``
u_down     +72.5        0                  ``out_r`` (output queue)
u_csr      +430.0       0                  ``regions_r``
ports      +433.7       0                  ``o_dn_req_addr``
=========  ===========  =================  ======================================

The five worst paths of the run:

=  ==========================================  ========================  ==========  =====
#  start                                       end                       slack (ps)  cells
=  ==========================================  ========================  ==========  =====
1  ``u_alu.g_fadd[8].u_fadd.stage_q[0]``       ``u_alu.w_wr[285]``       -297.6      37
2  ``u_alu.g_fadd[11].u_fadd.stage_q[0]``      ``u_alu.w_wr[382]``       -262.2      42
3  ``u_alu.g_fadd[11].u_fadd.stage_q[0]``      ``u_alu.w_wr[381]``       -238.0      42
4  ``u_alu.g_fadd[8].u_fadd.stage_q[0]``       ``u_alu.w_wr[258]``       -230.2      36
5  ``u_alu.g_fadd[8].u_fadd.stage_q[0]``       ``u_alu.w_wr[259]``       -230.2      36
=  ==========================================  ========================  ==========  =====

The five paths are one structure: the second stage of the F32 adder of a lane
(normalize and round, a chain of full adders) into the forwarding select of the
ALU's result register, with high fan-out at the first stage's register and at
the select. It has not been pipelined yet, so it stands as a miss with the
figure above.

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

The ALU did not change over the last three runs, so its figure moves by up to
about 120 ps from one synthesis to the next. The far request entries cost most
of the growth: 16 to 32 added about 100,000 cells and 15,000 um2, and 32 to 40
about 64,000 cells and 8,900 um2, nearly all of it in the entries' operand,
compare and result registers. The far target of 32 outstanding atomics needs
them for single-lane atomics.
