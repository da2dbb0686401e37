Lane ALU
========

``bzm_amo_alu`` performs the local atomics of the chunk buffer. It has sixteen
32-bit lanes, and the 64-bit types use lanes in pairs. Every operation takes the
L2 and L3 stages of the unit's pipeline, integer and F32 alike, so results leave
in order and each operation produces exactly one result write and one response.
Its ports are given in Atomic and reduction unit microarchitecture, section
"bzm_amo_alu". ``bzm_amo_alu_fadd`` is one lane of the F32 adder and
``bzm_amo_alu_pkg`` holds the adders both share.

Pipeline
--------

An operation is taken in cycle t, when ``i_valid`` and ``o_ready`` are both
high. We keep three results for forwarding.

=====  ==================================================================  ==========================
stage  contents                                                            result written
=====  ==================================================================  ==========================
S      operation taken in t-1: old chunk, integer result chunk, F32 first  not yet
       stage of every lane, response fields
W      result chunk and response, offered on ``o_wr`` and ``o_rsp``        in the first cycle in W
H      entry and chunk of the result written before W's                    before
=====  ==================================================================  ==========================

* L2 (cycle t). The old chunk is chosen (below), every integer lane is formed
  and the F32 lanes align their addends. Results go into S.
* L3 (t+1). The F32 lanes add, normalize and round. The chunk of S, with the
  F32 lanes or the integer result, is registered into W together with the
  response. For an F32 operation the integer result chunk in S holds the old
  bytes outside the mask, and a byte select in S, loaded with the operation's
  mask, picks the F32 lanes. Each select bit drives only its own byte.
* Write and response (t+2). ``o_wr_valid`` is high for exactly the first cycle
  of a result in W, so the buffer writes it once. ``o_rsp_valid`` stays high
  until ``i_rsp_ready``. A response that is not taken holds W and S behind it,
  and a new operation is then taken only while S is empty. The write has
  already happened, so a slow response port never delays the buffer's RAM.

An ATOMIC answers with RSP_READ_DATA holding the old value of each selected lane
and zeros elsewhere. A REDUCE answers with RSP_WRITE_ACK and zero data. The
``acquire`` and ``scope`` fields pass through unchanged.

Forwarding
----------

The buffer reads the chunk from its RAM in L1, the cycle before it first offers
the operation, and holds ``old`` until the operation is taken. ``old`` therefore
misses every result written from that read cycle on, and every result still in
S or W. The ALU tracks, for each of W and H, whether its write happened in the
read cycle of the operation now offered or later. The youngest result of the
same entry then replaces ``old`` in this order:

#. S, when its entry matches. If S holds an F32 operation its chunk is formed
   only in L3, so the new operation waits one cycle (``o_ready`` low).
#. W, when its entry matches and its write is not older than the read.
#. H, on the same condition.
#. Otherwise ``old``.

A result whose write is older than the read is never used, even when its entry
matches, because the buffer can free the entry and fill it with another chunk
in between. Every result carries the whole chunk, so the youngest match is
enough. At most three results can be missing from ``old``, because the
buffer offers nothing new while an operation waits, and the three slots hold
the three youngest results at the moment they are needed.

Integer operations on one chunk are taken one per cycle. Any operation right
after an F32 ADD on the same chunk waits one cycle, so dependent F32 additions
run at one every two cycles.

Arithmetic
----------

Integer lanes compute ADD, MIN, MAX, AND, OR, XOR, INC, DEC, EXCH and CAS as the
Atomic and reduction unit interface specification defines them in section
"Atomic operations and types". A 64-bit pair forms its upper half for both
carries and selects by the lower half's carry, and its compares join the halves
(upper signed or unsigned, lower unsigned). The lane's byte mask selects which
lanes are written. Bytes outside the mask keep the old chunk.

The L2 select waits for the entry compares, so each integer result, and the
exponent differences and fraction compare of each F32 lane, is formed for all
four candidates of ``old`` and the select picks among finished results.

The F32 adder follows the F32 ADD rules of the same section.

* L2 takes subnormal inputs as zeros of their sign and handles zeros,
  infinities and NaNs as a special result. For normal inputs it orders the
  operands by magnitude, so the difference is never negative, and shifts the
  smaller significand right by the exponent difference into 24 bits plus guard,
  round and sticky.
* L2 also inverts the aligned significand for a subtraction, so L3 only adds.
* L3 forms the sum beside three more sums from the same operands, each plus one
  unit of a placement (bit 4, 3 or 2 of the 28-bit sum). A sum that needs at
  most one place of normalization (carry out, none, or one place left) is
  rounded to nearest even by a select between the truncated sum and the
  matching incremented one, so no increment follows the add. The sum's
  leading bits choose the placement, and a carry out at the top exponent
  overflows to an infinity of the sum's sign. A cancellation of two places or
  more happens only for exponents at most one apart, so it is exact. The place
  of its leading one is guessed, as a one-hot vector, from the two significands
  beside the adder. The guess is exact or one short, and the sum bit at the
  guessed place tells which, so the correction does not wait for the
  normalization shift. The result is flushed to a zero of the sum's sign when it
  falls below the normal range.
* A sum of zero comes only from operands of equal magnitude and opposite signs,
  and L3 sees that in its registered operands without the adder. It gives +0,
  and -0 + -0 is -0.

Verification
------------

``make unit-amo-alu`` builds the ALU in Verilator and in the simulator, behind a
model of the buffer's RAM timing, and checks every result write, response and
final chunk against a C++ reference written from the operation table (host F32
addition with the flush and NaN rules applied around it). The model offers each
operation with the RAM contents of the cycle before, holds it until taken,
stalls the response port at random and fills idle entries with new data, so
results of a freed entry must not be forwarded. Each seed runs 56 F32 edge pairs
in both orders (subnormals, overflow to infinity, inf + -inf, NaN inputs, ties
to even, exact and deep cancellation, signed zeros), then the rates below, then 80,000
cycles of random operations of every type on hot and spread entries.

=====================================  ======  ============  ========================
figure (ALU alone, port always ready)  target  measured      make target
=====================================  ======  ============  ========================
integer operations on one chunk        0.95    1.000/cycle   ``make unit-amo-alu``
64-bit operations on one chunk         0.95    1.000/cycle   ``make unit-amo-alu``
F32 ADD on one chunk                   0.45    0.500/cycle   ``make unit-amo-alu``
F32 ADD on 16 chunks                   0.95    1.000/cycle   ``make unit-amo-alu``
=====================================  ======  ============  ========================

The figures are the ALU's share of the unit's targets. The unit's own figures
need the whole unit and are measured at its top level.

Timing
------

``make amo-alu-synth`` synthesizes the ALU alone for ASAP7 at 2.5 ns, slow
corner. By default it uses the ALU's own port budgets (``syn/bzm_amo_alu.sdc``)
because its ports are inside the unit. ``old`` comes straight from the buffer
RAM, whose read delay is 218 ps, and the other fields from the buffer's L2
register, so these inputs get 300 ps. ``i_rsp_ready`` and the outputs keep the
unit's 40% budget. Every input has the unit's minimum delay of 230 ps, because
its earliest source is a flop on the unit's clock tree.
``AMO_ALU_SDC=syn/bzm_amo_top.sdc`` gives every port the unit's 40% budget
instead, which is only a bound, because inside the unit the operation comes from
the buffer's L2 register.

Synthesis builds each adder only as fast as its layout estimate asks, so
``make amo-alu-synth`` and ``make amo-synth`` give the estimate a derate of 0.08
(``AMO_SYNTH_DERATE``) and time the netlist at 2.5 ns. The long paths are the
two F32 stages: the exponent difference, the alignment shift and the sticky bit
in L2, and the sum, the choice of placement and the result select in L3. Their
figures are recorded in Atomic unit synthesis and timing, section "Latest run".

The F32 adder keeps two stages, because with a third the local atomic's
response would miss the six-cycle target and dependent F32 additions would run
at one in three cycles, below the 0.45 target.
