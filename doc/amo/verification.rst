Atomic and reduction unit verification
======================================

The unit is verified by a C++ testbench (``dv/amo``) written from the atomic and
reduction unit interface specification, in the style of the slice's. It drives
``bzm_amo_top`` under Verilator and under the simulator, alone with a model of
the slice behind it, and in front of the real slice through the testbench top
``bzm_amo_slice_tb``. Every run starts from a random initial state whose seed is
printed, and the list runner fails a run whose log does not show it.

Models
------

We keep four models, each checked on its own by ``make amo-model-test`` without
the RTL.

* The operations of the specification's tables (``amo_ops``): every operation and
  type, INC and DEC in the type's ordering, CAS on all bits, and F32 ADD with round
  to nearest even, flushed subnormals and the one canonical NaN. F32 ADD is written
  twice, once with integer arithmetic and once through the host's double
  arithmetic, and the self-test compares the two on four million operand pairs
  besides the directed edge cases.
* An AXI memory (``far_mem``) that performs AtomicStore, AtomicLoad, AtomicSwap
  and AtomicCompare with the AWUSER operations, 40 to 400 cycles after the AW, in
  AW order per ID and in any order across IDs. It injects SLVERR and DECERR, also on
  only one of the B and R of a transaction, runs a remote agent that adds to the
  same words, and checks every AW against the specification's AXI encodings. It
  can hold AWREADY low for a set number of cycles of each AW, and it logs the
  first AWVALID cycle and the B and R handshakes of every AXI atomic.
* A model of the slice (``slice_port``) that follows the slice's "Where requests
  meet": requests of one group to one line take effect in acceptance order, other
  requests in any order after a random latency. Its contents are sectors cached
  over the shared memory. Write-through writes and the dirty bytes of a dropped
  sector reach memory after 40 to 400 cycles, and a DROP or RELEASE is answered
  only once the writes it waits for are in memory. It checks the unit's own
  requests (ops, scopes, masks and tags), the uniqueness of the passed tags and the
  limit of three releases per id.
* A memory behind the real slice (``slice_mem``) over the same store, for the runs
  in front of the slice.

Scoreboard
----------

The scoreboard (``amo_board``) accepts every value that some order of the
performed operations allows. For each word it keeps the states the word can be in
after some order of the operations accepted so far, with interchangeable
operations counted rather than listed. An ATOMIC's old values, a REDUCE's
acknowledgement, a plain write, a remote add and an error each narrow the states,
and a run fails when none is left. A plain read may return any value the word held
between its acceptance and its answer. Where the specification fixes the order
(atomics of one chunk are performed in acceptance order) the tests also check each
old value against that order. Every request must be answered exactly once, with
the right response op and zero data outside the mask and on every error.

The harness also checks that passed requests reach the slice unchanged apart from
the tag, that a passed read returns the slice's data, that no far atomic is
performed on a chunk without an answered drop since the unit's last fetch or write
of it, that far atomics of a chunk keep one AXI ID, and that no port takes a
transfer in reset.

Tests
-----

The lists are ``dv/amo/tests.list`` (the unit alone) and
``dv/amo/tests_slice.list`` (in front of the slice).

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - case
     - tests
   * - Every operation and type with lane masks, CAS matching and failing
     - ``amo_ops_local``, ``amo_ops_far``, ``amo_ops_lanes_hot``
   * - Every cell of the placement table
     - ``amo_placement``
   * - Refused requests, fetch, far, drop and own release errors
     - ``amo_errors_refused``, ``amo_errors_fetch``, ``amo_errors_far``,
       ``amo_errors_drop``, ``amo_review_a4_error``
   * - A failed fetch with four atomics waiting on the chunk: one fetch, four
       errors, no effect, CNT_FETCH_ERR of 1, whether later fetches succeed or
       fail
     - ``amo_fetch_error_waiting``, ``amo_fetch_error_every``
   * - Registers, interrupt and counters
     - ``amo_registers``
   * - CNT_FAR_PENDING against the cycles from each AW handshake to the last
       response, measured at the AXI port, with and without AW backpressure
     - ``amo_far_pending_count``, ``amo_far_pending_aw_stall``
   * - A passed READ that the slice answers with error and non-zero data,
       under every policy and scope: the answer upstream carries the error
       and zero data, and the unit fetches nothing
     - ``amo_probe_read_error_data``
   * - Each plain op at DIE scope through an idle unit reaches the slice port by
       the second cycle after its acceptance
     - ``amo_pass_plain_latency``
   * - A plain RELEASE at DIE and DEVICE scope behind local atomics of its
       requester held for their fetch (also with a plain WRITE held behind
       them), behind its far atomic with memory's responses held, and with
       three releases outstanding: it reaches the slice port only after the
       fetch's answer, the held WRITE, the last AXI response or the first
       release answer, and before a second release answer. At DEVICE the
       unit's own RELEASE comes first, and memory holds the atomics' sum when
       the RELEASE is answered. Requests of other requesters behind a waiting
       RELEASE follow it in order, and the port takes no third request
       meanwhile. Beside another requester's held and far atomics, of another
       group or of its own, a DIE RELEASE reaches the slice port two cycles
       after its acceptance
     - ``amo_release_local_die``, ``amo_release_local_device``,
       ``amo_release_far_die``, ``amo_release_far_device``,
       ``amo_release_limit_die``, ``amo_release_limit_device``,
       ``amo_release_other_requester``
   * - Reset under traffic, a request and an APB access in the first cycles
     - ``amo_reset_traffic``
   * - An APB read and write set up in the last cycle of reset: no assertion,
       completed in cycle 1, no effect
     - ``amo_apb_setup_in_reset``
   * - Hold queue full, buffer full with every entry pinned, 33 far atomics
     - ``amo_hold_full``, ``amo_buffer_pinned``, ``amo_far_limit``
   * - A plain write and a plain read meeting a buffered chunk
     - ``amo_plain_meets_buffer``
   * - A failed fetch with waiters of every kind (ATOMIC, REDUCE, CAS, F32 ADD,
       ACQUIRE semantics) on one lane and on others, accepted before and after
       the fetch leaves, with a plain READ and WRITE of the chunk among them and
       atomics of the line's other chunk and of another line in flight: every
       atomic of the chunk fails without effect after one fetch, the others are
       performed, and a later atomic fetches again. An atomic accepted from 8
       cycles before to 6 cycles after the unit takes the error answer.
       CNT_FETCH_ERR counts one per failed fetch
     - ``amo_recheck_fetch_error_mix``, ``amo_recheck_fetch_error_edge``
   * - A far atomic held while its chunk's entry is fetching, when the fetch
       fails: it then goes to memory and returns the old value
     - ``amo_recheck_fetch_error_far_waiter``
   * - A plain RELEASE at each scope between two READs, DIE RELEASEs with earlier
       passed requests and buffered atomics of their requester, a RELEASE right
       behind its requester's far atomic, and back-to-back plain requests of
       every op and scope, at a+2 and, with the slice port stalling, in order
     - ``amo_recheck_release_scopes``, ``amo_recheck_release_outstanding``,
       ``amo_recheck_release_behind_far``, ``amo_recheck_plain_stream``
   * - CNT_FAR and CNT_FAR_PENDING with AW and W backpressure, short and long
       memory latency, AXI atomics with and without R, 38 lanes at once and a
       lane with SLVERR
     - ``amo_recheck_far_pending``
   * - APB accesses set up in reset (PSEL high through reset, PENABLE high in
       reset, a reset of one cycle), each followed back to back by more
       accesses
     - ``amo_recheck_apb_reset``
   * - Every row of the Errors table: refused requests of each form (54 in a
       row), a failed fetch under four or five local atomics of several lanes
       with far atomics held behind it, SLVERR and DECERR on lanes of far
       ATOMIC, REDUCE, CAS, EXCH and INC, a failed drop under three far
       atomics, and failed own releases under plain and atomic releases; zero
       data on each error response and exact counters
     - ``amo_rules_refused``, ``amo_rules_fetch_error``,
       ``amo_rules_far_error``, ``amo_rules_drop_error``,
       ``amo_rules_release_error``
   * - Cycles added to passed READ, WRITE, DROP, ACQUIRE and RELEASE at each
       scope, idle, beside dirty entries and held far atomics, behind wide
       RELEASEs, and beside the unit's own writes, fetches and drops; passed
       responses carry the slice's data or zero on error
     - ``amo_rules_pass_latency``, ``amo_rules_pass_beside_own``,
       ``amo_rules_rsp_data``
   * - CNT_FAR_PENDING exact under AW stalls, W stalls, both, and long held
       responses, also from a clear in mid-traffic; CNT_FAR_ERR against a
       clear two to six cycles after an error B
     - ``amo_rules_far_pending``, ``amo_rules_far_error_clear``
   * - CNT_FAR against a clear whose access phase runs from two cycles before
       to three after the first AWVALID cycle of an AXI atomic, with AWREADY
       low for 0, 1 and 5 cycles. CNT_FAR_ERR against a clear around the
       first error response of an AXI atomic whose R, B or both fail, four
       cycles apart in either order or in one cycle, and of six AXI atomics of
       one far ATOMIC with three failing. Reads of both counters from two
       cycles before to ten after the event
     - ``amo_far_count_clear``, ``amo_far_error_clear_r``,
       ``amo_far_error_clear_lanes``, ``amo_far_counter_read``
   * - Random local and far atomics with passed requests, fences and errors
       from the slice and AXI, checked by the scoreboard, with every error kind
       required to occur
     - ``amo_rand_errors``
   * - Register reset values, unlisted bits, the counter read and clear rules at
       their cycle boundaries, per-bit ERR_STATUS clears and ``o_irq``, and nine
       accesses set up in reset
     - ``amo_reg_rules_reset_values``, ``amo_reg_rules_unlisted_bits``,
       ``amo_reg_rules_counter_read``, ``amo_reg_rules_counter_clear``,
       ``amo_reg_rules_counter_internal``, ``amo_reg_rules_err_status``,
       ``amo_reg_rules_apb_reset``
   * - Design review findings A1 to A5
     - ``amo_review_a1_write``, ``amo_review_a1_drop``, ``amo_review_a2``,
       ``amo_review_a3``, ``amo_review_a4``, ``amo_review_a5``
   * - Use cases 1 to 4 (use case 5 is the error tests)
     - ``amo_uc1_local``, ``amo_uc1_far``, ``amo_uc2_histogram``,
       ``amo_uc3_far_counters``, ``amo_uc4_region_change``

Targets
-------

Each target of the specification's Targets table has a make target that prints
its figure and fails when the figure misses the target.

=================================================  ===========================
figure                                             make target
=================================================  ===========================
pass-through rate, cycles added to a request and   ``amo-target-pass``
to a response
hot reductions                                     ``amo-target-hot-reduce``
hot atomics with return on one word                ``amo-target-hot-atomic``
F32 ADD on one word and on 16 chunks               ``amo-target-f32``
far atomics outstanding                            ``amo-target-far``
local atomic latency                               ``amo-target-latency``
=================================================  ===========================

The specification lets a local atomic accepted between the slice's answer to a
failed fetch and the first error response either fail or fetch the chunk again
(Atomic and reduction unit interface specification, section "Errors"). We
require the error for one accepted 8 cycles or more before the slice's answer
while nothing holds the request stage, and success for one accepted after every
atomic that waited has been answered.

We read two of the targets as follows. The hot reductions use 63 requesters,
since id 63 is the unit's own. The far target needs a peak of 32 AXI atomics
outstanding and a mean of at least 0.95 times 32 over 40,000 cycles.

Status
------

On the current tree, ``make amo-test`` passes with 112 of 112 runs of the unit
alone and 13 of 13 in front of the slice with DROP.
``make amo-targets`` meets all six targets, and ``make amo-coverage`` gives
98.9% of lines and 98.9% of branches. The coverage figure leaves out the
macro models and the RAM wrapper's tiling functions, as the slice's does
(Verification, section "Coverage"); before the exclusions matched the
unit's file paths, the same runs gave 90.5% of lines.

Limits of the testbench:

* The specification gives no port cycle for the events of the ERR_STATUS bits,
  so ``amo_reg_rules_err_status`` checks them with bounds, not exact cycles.
* The specification gives CNT_FAR and CNT_FAR_ERR their events at the AXI port
  (section "Registers"). ``amo_far_count_clear``, ``amo_far_error_clear_r``,
  ``amo_far_error_clear_lanes`` and ``amo_far_counter_read`` check them to the
  cycle at the unit's ports for uncached far atomics at DIE scope, and the far
  engine's bench checks both events in every cycle of its traffic, AW
  backpressure included, at the engine's own ports. ``amo_reg_rules_counter_read``
  checks them with bounds.
* CNT_FAR divided into CNT_FAR_PENDING is a mean latency only once the far
  traffic has stopped, because CNT_FAR counts an atomic from its first AW cycle,
  before its AW handshake starts its outstanding cycles.
* The slice-port model cannot answer a WRITE, an ACQUIRE or the unit's own WRITE
  with an error at a valid scope or give data with a non-READ answer, and no
  test gives EXOKAY, so these cases are not tested.
* The search of orders grows with the number of different operations in flight on
  one word. Past 60,000 states the run fails. The random tests keep at most four
  requests in flight where operations are mixed.
* The slice model has no fills in flight or evictions, and an ACQUIRE wider than
  DIE simply drops the clean sectors of regions that are not write-back.
* A DIE read of a word that the remote agent writes may return a stale copy, so
  the final values of such words are read after an ACQUIRE at DEVICE scope.
