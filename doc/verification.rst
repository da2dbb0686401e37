Verification
============

The slice is verified at two levels. The top-level testbench (``dv/tb``) drives
``bzm_top`` from C++ under Verilator and under the simulator, with a
transaction-level reference model written from the interface specification, an
AXI memory model with 40 to 400 cycles of out-of-order latency (in order per id),
error injection and simulated remote writers, and a scoreboard that checks every
response against the visibility rule. Every run starts from a random initial
state, holds reset, and checks the concurrent assertions of the RTL. Unit
testbenches exist for the RAM wrappers, the register block, the MSHR file and the
fence engine (``dv/unit``).

Regression
----------

``make test`` runs the unit testbenches on three seeds under both simulators and
the regression list ``dv/tests/cases/regress.list`` (directed and random tests on
fixed seeds, with response and AXI backpressure, errors, reset in mid-traffic and
a request in the first cycle after reset). Tests that fail for a known reason
are listed in ``dv/tests/known_issues.list``; they are reported on every run and
do not fail it.

Coverage
--------

``make coverage`` runs the regression list on a coverage build and fails below
90% of the lines or branches of ``rtl/``. The macro models in ``rtl/macros`` are
simulation models of ASAP7 macros, not design, and are excluded, as are the
constant functions of the RAM wrapper that run only at elaboration; the reasons
are in ``dv/tb/coverage.vlt``.

Mutants
-------

The table ``dv/mutants/mutants.tsv`` holds 30 one-line faults, drawn once by
``dv/mutants/draw.sh`` with shuf over the eight units' logic, 15 in control logic
and 15 in data paths, each with its fault from a fixed operator list and the test
that must catch it. They are deliberate test bugs: ``dv/mutants/run.sh`` applies
each to a copy of the RTL and never to the product. A build error or a
wall-clock time-out is not a kill.

The first run of the whole table (``dv/mutants/run.sh``, all units) gave 24
killed and 6 survivors:

=====  ======  ================================================================
id     unit    survivor
=====  ======  ================================================================
M01    req     victim way selection in the PLRU tree; the tests check data, not
               which unpinned way is chosen
M20    req     PLRU touch of the tree node; as M01
M11    req     fence-waiting term of the T2 hold rule
M23    axi     reset value of the fill hold flag
M27    axi     error flag of fill beats served from evicted data; the catching
               test (``rand_mixed``) rarely forwards from the write buffer
M24    data    reset value of a bank pipeline flag
=====  ======  ================================================================

Each survivor needs a new test or an equivalence proof before its unit's share
joins CI. CI runs the shares of the MSHR file, fence engine, replay queue, write
buffer and register block (``make mutants``), whose mutants were all killed.

Not done yet
------------

Formal proofs (SymbiYosys) of ordering and of the free lists at reduced sizes are
not written.
