Atomic and reduction unit microarchitecture
===========================================

The unit is one clock domain built from seven blocks. ``bzm_amo_in`` takes the
request port into a two-place stage and decodes there. ``bzm_amo_hold`` is the
point of order: it checks the stage's head against the lines in use and routes
it to the slice, the chunk buffer, the far engine or its hold queue.
``bzm_amo_buf`` and ``bzm_amo_alu`` perform local atomics, ``bzm_amo_far``
performs far ones on AXI, ``bzm_amo_down`` owns the slice port and the upstream
response port, and ``bzm_amo_csr`` holds the registers. The records passed
between the blocks are in ``bzm_amo_pkg`` and the wiring is in ``bzm_amo_top``.

Pipeline
--------

We count cycles from acceptance in cycle a.

* I1 (cycle a, ``bzm_amo_in``). The request is taken into the stage with its
  region policy, its class (pass, local, far, error) and its checks, all formed
  from the ports in the acceptance cycle, as the slice forms its policy.
* I2 (a+1 at the earliest, ``bzm_amo_hold``). The head of the stage is compared
  with the buffer tags, the far tags, the held lines and the blocked buckets, and
  leaves the stage in the same cycle into one of: the pass queue of
  ``bzm_amo_down``, the buffer's L1 register, the far engine's queue or the hold
  queue. A woken held request takes I2 ahead of the stage.
* D (a+2). The pass queue's head is offered on the slice port. The slice port
  is driven from the pass queue's flops through one arbiter mux.
* L1 (a+2, ``bzm_amo_buf``). Entry index known from I2; the buffer RAM is read
  for the chunk.
* L2 (a+3, ``bzm_amo_alu``). RAM data or the forwarded chunk; integer result of
  every lane in one stage; first stage of the F32 adder.
* L3 (a+4, ``bzm_amo_alu``). Second F32 stage; results are registered for the
  buffer write and the response.
* R (a+5, ``bzm_amo_down``). The registered result of L3 wins the response
  arbiter and enters the output queue, which offers it upstream in a+6.

Responses of the slice are registered once in ``bzm_amo_down`` and offered
upstream in the next cycle.

=========================================  ============  ====================================
target                                     budget        pipeline
=========================================  ============  ====================================
cycles added to a passed request           at most 2     I1, I2; offered in a+2
cycles added to a response                 at most 1     one response register
local atomic on a buffered chunk           at most 6     I1, I2, L1, L2, L3, R: offered a+6
hot atomics and reductions on one chunk    0.95/cycle    integer result forwarded from L2 to
                                                         the next op's L2, so one per cycle
F32 ADD on one word                        0.45/cycle    result after L3, forwarded to L2:
                                                         one every 2 cycles (0.5)
F32 ADD on 16 chunks                       0.95/cycle    no dependence, one per cycle
pass-through all-hit traffic               0.95/cycle    I2 and the pass queue take one per
                                                         cycle; ready stays high
=========================================  ============  ====================================

These budgets are the design's. Each target has a make target of the testbench
that measures it (Atomic and reduction unit verification, section "Targets").

The far engine has 40 request entries, eight more than the AXI atomics it keeps
outstanding, so that new far atomics can wait in it while 32 are outstanding and
single-lane atomics keep 32 in flight. ``make amo-unit-front`` runs the request
stage, the hold stage and ``bzm_amo_down`` with a slice model that answers in two
cycles. It gave 1,999 of 2,000 cycles with a passed request accepted, each
request at the slice port 2 cycles after its acceptance, and every answer
offered upstream in the cycle after the slice gave it.

Path lengths for 2.5 ns at the slow corner:

* I1 holds the region lookup of the slice's package function (8 regions, split
  compares) and the lane checks, behind the input budget of 1 ns.
* I2 compares one chunk address against 32 buffer tags, 32 far tags and 16 held
  lines (80 compares of 41 or 42 bits), then selects one of four outputs.
* L2 holds one 32-bit add, compare or logic op per lane, and the 64-bit lanes
  join two 32-bit halves with a carry select (two 1.1 ns add stages would not
  fit, so the upper half is formed for both carries). The F32 adder aligns and
  adds in L2 and normalizes and rounds in L3.

Downstream tags
---------------

The unit replaces the tag of every request it sends with a requester id by a
slot of a pool of 256. The slot remembers the original tag, the request's
bucket and its kind (passed, release part, acquire part, passed release whose own
release failed). The answer's tag names the slot, so the router finds the kind,
restores the tag and counts down the bucket without a search. Free slots come
from a counter until it reaches 256 and then from a queue of freed slots, so
reset needs no walk. When no slot is free, the pass queue waits.

Own requests carry ``AMO_OWN_ID`` and the tags of the Atomic and reduction unit
interface specification, section "Downstream tags".

Blocks
------

Every block has ``i_clk`` and ``i_rst_n``. Records are those of ``bzm_amo_pkg``;
``bzm_pkg`` types are marked ``bzm_pkg::``. A valid/ready pair transfers in a
cycle where both are high. A valid never depends on the ready of the same cycle.
Valid is never withdrawn, except on the outputs of I2 (``o_pass``, ``o_local``,
``o_far`` and ``o_rsp`` of ``bzm_amo_hold``), which are the decision of the cycle
and can change when the state they were formed from changes.

The ``acquire`` flag of ``alu_op_t`` and ``amo_rsp_t`` is set for an ATOMIC or
REDUCE whose semantics are ACQUIRE or ACQ_REL (``sem[0]``), and ``scope`` is the
request's scope. ``bzm_amo_down`` then runs the acquire part before the response
goes upstream.

Single-cycle commands (``alloc``, ``clean``, ``free``, ``acq_clean``, ``leave_wb``,
``region_change``) have no ready and are taken in the cycle they are valid. A
``done`` pulse follows its request at the earliest in the next cycle.

bzm_amo_in
~~~~~~~~~~

The two-place stage with a registered ready, decode, checks, region lookup and
class. The head is always place 0, and the younger request moves up when the head
leaves, so ``o_dec`` comes straight from flops. Requests that need a release part
(a RELEASE, or an atomic with RELEASE or ACQ_REL semantics) run its steps at the
head of the stage, so ``o_dec_valid`` stays low until they are done. The step
machine issues one fence at a time. A plain RELEASE at DIE scope has only the
drain step, so it is offered in any cycle at the head in which its requester is
drained and below the release limit, and reaches the slice port in a+2 like a READ
when nothing is in its way. Once offered it waits in ``STEP_DONE`` and stays
offered until I2 takes it. Refused requests leave as error responses without
reaching I2.

======================  =========  =====  =====================================================
port                    dir        width  meaning
======================  =========  =====  =====================================================
``i_req_*``             in         --     upstream request fields, as the top
``o_req_ready``         out        1      registered ready
``i_enable``            in         1      CTRL.ENABLE
``i_regions``           in         --     ``bzm_pkg::region_t [REGIONS-1:0]``, committed table
``i_default_policy``    in         2      ``bzm_pkg::policy_e``
``o_dec_valid``         out        1      the head is ready for I2
``i_dec_ready``         in         1      I2 takes it
``o_dec``               out        --     ``amo_req_t``
``o_err_valid``         out        1      a refused request is answered
``i_err_ready``         in         1
``o_err``               out        --     ``rsp_t``
``o_fence_valid``       out        1      a release of a release part
``i_fence_ready``       in         1
``o_fence``             out        --     ``fence_t``
``i_fence_done_valid``  in         1      that release is answered
``i_fence_done_error``  in         1      with error
``o_flush_valid``       out        1      write non-write-back entries that are dirty or busy
``i_flush_ready``       in         1
``i_flush_done``        in         1      every write of the flush is answered (pulse)
``i_held_ids``          in         64     requester has a request in the hold queue
``i_far_busy_ids``      in         64     requester has a far atomic queued or outstanding
``i_rel_room``          in         64     id has fewer than three releases outstanding
``o_evt_refused``       out        1      a request refused (counter event)
``o_evt_reduce``        out        1      a REDUCE accepted
``o_evt_rel_error``     out        1      an own release answered with error
======================  =========  =====  =====================================================

bzm_amo_hold
~~~~~~~~~~~~

Stage I2 and the hold queue. The queue holds 16 ``amo_req_t`` in a RAM behind
the RAM wrapper and, in flops, each one's line, age order and reason (buffer
entry, far slot, bucket, free entry, line order). A held request is woken by the
event of its reason and retried in I2, oldest first per line. The next request of
a line can be picked while the one ahead of it is retried, so a line with a
backlog drains one request per cycle; when the one ahead stays, the one behind is
held again without effect. A local atomic that
misses asks the buffer for ``i_alloc_entry`` in I2 and waits for its fetch in the
queue. When a fetch fails, the atomic waiting on it is answered with error from
here, and so is every local atomic of the same chunk queued behind it in line
order, so the chunk is fetched once. Each entry keeps its chunk half and a local
flag in flops for this. Other requests of the line behind it are retried as
usual, and a far atomic among them goes to the far engine.

======================  =========  =====  =====================================================
port                    dir        width  meaning
======================  =========  =====  =====================================================
``i_dec_valid``         in         1      head of the stage
``o_dec_ready``         out        1      I2 takes it
``i_dec``               in         --     ``amo_req_t``
``i_buf_tags``          in         --     ``buf_tag_t [BUF_ENTRIES-1:0]``
``i_buf_wake``          in         32     entry finished a fetch, write or its operations,
                                          or was freed (pulse)
``i_buf_fail``          in         32     entry's fetch failed (pulse)
``o_alloc_valid``       out        1      allocate ``i_alloc_entry`` for a chunk
``o_alloc_chunk``       out        42     chunk to fetch
``o_alloc_wb``          out        1      its policy is write-back
``i_alloc_ok``          in         1      an entry can be allocated this cycle
``i_alloc_entry``       in         5      the entry that would be allocated
``o_clean_valid``       out        1      write the dirty bytes of an entry
``o_clean_entry``       out        5
``o_free_valid``        out        1      a plain WRITE or DROP passes, free its clean entry
``o_free_entry``        out        5
``i_far_tags``          in         --     ``far_tag_t [FAR_SLOTS-1:0]``
``i_far_wake``          in         32     slot freed (pulse)
``i_bucket_block``      in         64     a unit request waits on the bucket
``o_pass_valid``        out        1      to the pass queue
``i_pass_ready``        in         1
``o_pass``              out        --     ``amo_req_t``
``o_local_valid``       out        1      to buffer L1
``i_local_ready``       in         1
``o_local``             out        --     ``local_op_t``
``o_far_valid``         out        1      to the far engine
``i_far_ready``         in         1
``o_far``               out        --     ``far_req_t``
``o_rsp_valid``         out        1      error answer of an atomic whose fetch failed
``i_rsp_ready``         in         1
``o_rsp``               out        --     ``rsp_t``
``o_held_ids``          out        64     requester has a request in the queue
``o_evt_hold``          out        1      the queue is not empty
``o_evt_buf_hit``       out        1      a local atomic found its chunk valid at its first I2
``o_evt_buf_miss``      out        1      a local atomic allocated an entry
======================  =========  =====  =====================================================

bzm_amo_buf
~~~~~~~~~~~

The 32 entries: tags, states, per-byte dirty bits, busy counts, write counts,
ages and the write-back flag in flops, and data in a 32 x 512 bit 1R1W RAM behind
``bzm_ram_1r1w`` (``bzm_amo_buf_pick`` makes the victim and write choices).
Victim choice and the next free entry are registered, so ``o_alloc_entry`` is a
flop. ``o_alloc_ok`` is low in a cycle where that entry took an operation, an
allocation, a clean or a free in the cycle before, so I2 never allocates an entry
that its previous decision used. An entry that takes an operation in a cycle is
not freed in that cycle by any other cause (acquire part, far eviction, region
change).

* Victim. The lowest free entry, else the oldest allocated clean entry with no
  operation, write or eviction in progress. When there is none, the oldest dirty
  entry without operations is written to make room, unless a clean entry only
  waits for a write answer.
* Writes. They are chosen round robin, and those that a request waits for (a clean
  from I2, an eviction, a release flush, leaving write-back) go ahead of age-limit
  and room writes. At most one write is between its choice and the slice port at a
  time, and an entry has at most three unanswered.
* Read port. L1 reads first. The copy of a write takes the port in a cycle where
  L1 has nothing to read, or stops one operation after it has waited a cycle.
* Write port. ALU results go first. A fill that has waited a cycle for the port
  stops new operations until it is written, because a waiting fill holds the
  slice's answer port of ``bzm_amo_down``.
* Age limit. With AGE_LIMIT = L, the write is offered L + 4 cycles after
  ``o_tags`` first shows the entry dirty (measured by ``make unit-amo-buf`` for L
  = 5, 25 and 45). L = 0 writes nothing.
* An eviction of an entry that is already free is answered 2 cycles after it is
  taken.
* ``o_wake`` and ``o_fail`` are flop outputs. They pulse in the first cycle whose
  ``o_tags`` show the change (fetch done, write answered, operations done, dirty
  bytes copied, entry freed or failed).
* Timing seen by the ALU. An operation taken by I2 in cycle k is in L1 in k+1 (RAM
  read), and ``o_alu`` is offered from k+2 with ``old`` the RAM output.
  ``o_op_ready`` depends on ``i_alu_ready`` in the same cycle.
* Readies are low from the first reset edge through cycle 0.

======================  =========  =====  =====================================================
port                    dir        width  meaning
======================  =========  =====  =====================================================
``i_op_valid``          in         1      local atomic from I2
``o_op_ready``          out        1
``i_op``                in         --     ``local_op_t``
``o_tags``              out        --     ``buf_tag_t [BUF_ENTRIES-1:0]``
``o_wake``              out        32     see ``bzm_amo_hold``
``o_fail``              out        32
``i_alloc_valid``       in         1      allocation from I2
``i_alloc_chunk``       in         42
``i_alloc_wb``          in         1
``o_alloc_ok``          out        1
``o_alloc_entry``       out        5
``i_clean_valid``       in         1      write the entry's dirty bytes
``i_clean_entry``       in         5
``i_free_valid``        in         1      free the clean entry
``i_free_entry``        in         5
``o_alu_valid``         out        1      L1 to the ALU
``i_alu_ready``         in         1
``o_alu``               out        --     ``alu_op_t``
``i_alu_wr_valid``      in         1      result write, taken in every cycle
``i_alu_wr``            in         --     ``alu_write_t``
``o_fetch_valid``       out        1      READ of a chunk
``i_fetch_ready``       in         1
``o_fetch``             out        --     ``fetch_t``
``i_fill_valid``        in         1      its answer
``o_fill_ready``        out        1
``i_fill``              in         --     ``fill_t``
``o_write_valid``       out        1      WRITE of dirty bytes
``i_write_ready``       in         1
``o_write``             out        --     ``write_t``
``i_write_done_valid``  in         1      its answer
``i_write_done``        in         --     ``write_done_t``
``i_evict_valid``       in         1      far engine: write and free an entry
``o_evict_ready``       out        1
``i_evict_entry``       in         5
``o_evict_done_valid``  out        1      the entry is written, answered and freed
``o_evict_done_entry``  out        5
``i_flush_valid``       in         1      release part: non-write-back dirty or busy entries
``o_flush_ready``       out        1
``o_flush_done``        out        1      their writes are answered (pulse)
``i_acq_clean``         in         1      free clean, idle non-write-back entries
``i_age_limit``         in         16     AGE_LIMIT
``i_leave_wb``          in         1      write every dirty entry (pulse)
``i_region_change``     in         1      clear every write-back flag (pulse)
``o_flush_busy``        out        1      CTRL.FLUSH_BUSY
``o_evt_local``         out        1      a result written (one per local atomic)
``o_evt_fetch_error``   out        1      a fetch answered with error
======================  =========  =====  =====================================================

bzm_amo_alu
~~~~~~~~~~~

Sixteen 32-bit lanes, paired for 64-bit types, in two stages (``bzm_amo_alu_fadd``
is one lane of the F32 adder, ``bzm_amo_alu_pkg`` the adders both use). An
operation taken in cycle t (L2) gives its ``o_wr_valid`` pulse and ``o_rsp_valid``
in t+2, for integer and F32 operations alike, one write per operation, also when
no byte changes. ``old`` misses every result written from the cycle of the L1 read
on, so the ALU forwards exactly those results of the same entry and never an older
remembered one, because an entry can be freed and refilled with another chunk
between two operations on it. An operation on the entry of the F32 operation just
taken waits one cycle. ``o_ready`` depends on ``i_rsp_ready`` and ``i_op.entry``
in the same cycle, and the pipeline stalls while ``i_rsp_ready`` is low.

======================  =========  =====  =====================================================
port                    dir        width  meaning
======================  =========  =====  =====================================================
``i_valid``             in         1      operation from L1
``o_ready``             out        1
``i_op``                in         --     ``alu_op_t``
``o_wr_valid``          out        1      result chunk for the buffer
``o_wr``                out        --     ``alu_write_t``
``o_rsp_valid``         out        1      response, with its acquire part flag
``i_rsp_ready``         in         1
``o_rsp``               out        --     ``amo_rsp_t``
======================  =========  =====  =====================================================

bzm_amo_far
~~~~~~~~~~~

The far engine holds 32 slots (chunk, state, outstanding count), 40 request
entries that gather lane results, per-requester counts of far atomics queued or
outstanding, and the AW/W issue and B/R return of up to 32 AXI atomics. A new
chunk's slot runs the eviction and the drop before its first lane is issued.
The limit of 32 comes from the transaction table, which holds a transaction from
its choice for issue to its retirement. ``o_evt_pending`` is a separate count from
each AW handshake to the transaction's last response (B, and R for an ATOMIC).
In each cycle it gives the transactions whose AW handshake came before that
cycle and whose last response did not, so CNT_FAR_PENDING sums exactly the AXI
interval of each transaction. Both ends are seen one cycle late, the AW
handshake from a register and the response at its match, so the port carries
the next value of the count register ``pending_r``.

The two other counter events are placed at the AXI port as well:

* ``o_evt_far`` is high in the first cycle of each AXI atomic's AW. It is
  registered from the load of the AW register, so it starts at the same edge as
  the atomic's AW. The choice for issue is not used, because under AW
  backpressure it can come several cycles before the AW.
* ``o_evt_far_error`` counts, in the match cycle, the AXI atomics whose first B
  or R with an error was taken in the cycle before. The transaction's error bit
  keeps a later error response of the same atomic from counting again. A B and
  an R of two atomics can fail in one cycle, so the event is two bits wide.
  Because it already comes a cycle late, the register file adds it without its
  entry register.

======================  =========  =====  =====================================================
port                    dir        width  meaning
======================  =========  =====  =====================================================
``i_req_valid``         in         1      far atomic from I2
``o_req_ready``         out        1      registered: a slot and a request entry are free
``i_req``               in         --     ``far_req_t``
``o_tags``              out        --     ``far_tag_t [FAR_SLOTS-1:0]``
``o_wake``              out        32     slot freed (pulse)
``o_busy_ids``          out        64     requester has a far atomic queued or outstanding
``o_evict_valid``       out        1      write and free the chunk's buffer entry
``i_evict_ready``       in         1
``o_evict_entry``       out        5
``i_evict_done_valid``  in         1
``i_evict_done_entry``  in         5
``o_drop_valid``        out        1      DROP of the chunk
``i_drop_ready``        in         1
``o_drop``              out        --     ``drop_t``
``i_drop_done_valid``   in         1      its answer
``i_drop_done``         in         --     ``drop_done_t``
``o_rsp_valid``         out        1      response
``i_rsp_ready``         in         1
``o_rsp``               out        --     ``amo_rsp_t``
``o_aw*``, ``i_aw*``    --         --     AXI AW, as the top
``o_w*``, ``i_wready``  --         --     AXI W
``i_b*``, ``o_bready``  --         --     AXI B
``i_r*``, ``o_rready``  --         --     AXI R
``o_evt_far``           out        1      first cycle of an AXI atomic's AW (one per lane)
``o_evt_pending``       out        6      AXI atomics from AW handshake to last response
``o_evt_far_error``     out        2      AXI atomics whose first error response came in
                                          the cycle before
``o_evt_drop_error``    out        1      a drop answered with error
======================  =========  =====  =====================================================

bzm_amo_down
~~~~~~~~~~~~

The pass queue (two places, registered ready), the tag pool, the bucket counts,
the release counts per id, the table of parked acquire parts (8 entries with their
responses), the arbiter into the slice port, the router of the slice's answers and
the upstream response arbiter. Fences of ``bzm_amo_in`` enter the pass queue, so a
release part never overtakes an earlier passed request. Fetches, writes and drops
wait until their bucket's count is zero, and while one waits its bucket is
blocked. The slice port takes, in order of priority: an own request whose bucket
is clear, an acquire part, the pass queue. The unit's own results are chosen round
robin among their sources (refusals, failed fetches, local and far results,
answered acquire parts). While one of them waits, the answer port takes nothing in
the cycle after each slice answer it sends upstream, so that the waiting result
enters the output queue.

======================  =========  =====  =====================================================
port                    dir        width  meaning
======================  =========  =====  =====================================================
``i_pass_valid``        in         1      passed request from I2
``o_pass_ready``        out        1      registered
``i_pass``              in         --     ``amo_req_t``
``o_bucket_block``      out        64     a unit request waits on the bucket
``o_rel_room``          out        64     id has fewer than three releases outstanding
``i_fence_valid``       in         1      release part fence
``o_fence_ready``       out        1
``i_fence``             in         --     ``fence_t``
``o_fence_done_valid``  out        1      its answer
``o_fence_done_error``  out        1
``i_err_valid``         in         1      refused request answer from ``bzm_amo_in``
``o_err_ready``         out        1
``i_err``               in         --     ``rsp_t``
``i_hold_rsp_valid``    in         1      fetch failure answers from ``bzm_amo_hold``
``o_hold_rsp_ready``    out        1
``i_hold_rsp``          in         --     ``rsp_t``
``i_alu_rsp_valid``     in         1      local results
``o_alu_rsp_ready``     out        1
``i_alu_rsp``           in         --     ``amo_rsp_t``
``i_far_rsp_valid``     in         1      far results
``o_far_rsp_ready``     out        1
``i_far_rsp``           in         --     ``amo_rsp_t``
``i_fetch_valid``       in         1      from the buffer
``o_fetch_ready``       out        1
``i_fetch``             in         --     ``fetch_t``
``o_fill_valid``        out        1
``i_fill_ready``        in         1
``o_fill``              out        --     ``fill_t``
``i_write_valid``       in         1
``o_write_ready``       out        1
``i_write``             in         --     ``write_t``
``o_write_done_valid``  out        1
``o_write_done``        out        --     ``write_done_t``
``o_acq_clean``         out        1      an ACQUIRE wider than DIE was sent (pulse)
``i_drop_valid``        in         1      from the far engine
``o_drop_ready``        out        1
``i_drop``              in         --     ``drop_t``
``o_drop_done_valid``   out        1
``o_drop_done``         out        --     ``drop_done_t``
``o_dn_req_*``          --         --     slice request port, as the top
``i_dn_rsp_*``          --         --     slice response port, as the top
``o_rsp_*``             --         --     upstream response port, as the top
======================  =========  =====  =====================================================

bzm_amo_csr
~~~~~~~~~~~

APB registers, counters and the interrupt, as the Atomic and reduction unit
interface specification gives them in section "Registers". Region writes are
staged and committed by the slice's own ``bzm_region_table``. Every counter event
is registered on entry, so no counter adder sits behind a unit's late logic. The
far error is the exception, as at the slice's B error: it comes from the far
engine's registered B and R one cycle after the response and is added as it
comes. A CNT_CTRL clear drops it with the other events of the cycle before the
access phase, and ERR_STATUS.FAR_ERR is set from it at the same edge.

======================  =========  =====  =====================================================
port                    dir        width  meaning
======================  =========  =====  =====================================================
``i_p*``, ``o_p*``      --         --     APB, as the top
``o_irq``               out        1
``o_enable``            out        1      CTRL.ENABLE
``o_default_policy``    out        2      ``bzm_pkg::policy_e``
``o_regions``           out        --     ``bzm_pkg::region_t [REGIONS-1:0]``
``o_age_limit``         out        16     AGE_LIMIT
``o_leave_wb``          out        1      a write that can move an address out of write-back
``o_region_change``     out        1      any REGION_CTRL or CTRL write (pulse)
``i_flush_busy``        in         1      CTRL.FLUSH_BUSY
``i_events``            in         --     ``amo_events_t``
======================  =========  =====  =====================================================

Own release and flushes
-----------------------

``o_leave_wb`` and ``o_region_change`` rise in the cycle after the access phase
of the register write, and ``bzm_amo_buf`` marks every entry that is dirty then
for the flush that ``o_flush_busy`` reports. The release part's flush marks the
entries whose write-back flag is clear and that are dirty or busy, and writes each
once its operations are done. An entry's write-back flag is set at allocation
from the policy of its atomic and cleared by any region change, so an entry whose
region may have left write-back is flushed.

Unit checks
-----------

``make amo-unit-test`` builds each check with Verilator and runs it in Verilator
and in the simulator, on seed 1 (``AMO_UNIT_SEED``). Expected values are written
into the checks from these notes and the Atomic and reduction unit interface
specification.

==========================  ================================================================
target                      what it checks
==========================  ================================================================
``amo-unit-in``             ready after reset and under a full stage, one request per cycle,
                            every refusal of the errors table, whole lanes, every cell of
                            the placement table, release parts at DIE and DEVICE scope with
                            their waits, a failed release part, plain releases and the
                            release limit, a plain DIE release offered in the cycle after
                            its acceptance and held stable
``amo-unit-in_random``      3,000 random requests (seed 1 in Verilator: 834 refused, 490 with
                            release parts) against a reference decode and random answers:
                            order, classes, refusals and the steps of each release part
``amo-unit-hold``           routing of each class, allocation and wake-up on a fetch, dirty
                            bytes written before a plain write that then frees the entry,
                            atomics on an entry with a unit write in flight, a far atomic
                            after local operations, far slots, a failed fetch, four
                            atomics of one chunk failed by one fetch while an atomic of
                            the other chunk still fetches, bucket holds, per-line order, a
                            full queue and fences past it
``amo-unit-hold_random``    4,000 random requests against a random buffer and far engine:
                            every request leaves once, in line order, within 400 cycles
``amo-unit-down``           tags restored, 2 cycles in and 1 out, a fetch after a passed
                            write of its line, the release limit, release parts, the own
                            release, an acquire part, own writes and drops, refusals, a
                            release whose own release failed, one request per cycle
``amo-unit-down_random``    20,000 cycles of random sources and a slice model with random
                            latency, errors and backpressure: every answer given once, tags
                            unique, no fourth release, no unit request before the passed
                            requests of its line are answered
``amo-unit-front``          the request stage, hold stage and slice side together: pass-through
                            rate and delay, a far atomic's release part, and a plain DIE
                            release at the slice port 2 cycles after acceptance
==========================  ================================================================

The far engine and the register file have their own testbenches, run by
``make unit-amo-far`` and ``make unit-amo-csr``. At every quiet point of its
traffic the far engine's bench compares CNT_FAR_PENDING's event, summed over
every cycle, with the cycles from each AXI atomic's AW handshake to its last
response, with and without AW backpressure. In every cycle it also compares the
event with the AXI atomics outstanding in that cycle, checks that CNT_FAR's event
is high exactly in the first cycle of each AW, and checks that CNT_FAR_ERR's
event equals the AXI atomics whose first error response was taken in the cycle
before. A directed case holds memory until a failing REDUCE and a failing ATOMIC
of one chunk are both due, so that the REDUCE's B and the ATOMIC's R come in one
cycle and must give two error events, and the ATOMIC's B none. The register
file's bench resets it with an APB read of ID and a write of AGE_LIMIT set up in the last
cycle of reset. Each access phase must last 2 cycles without PSLVERR, the read
must return 0, the write must have no effect and no assertion may fire.

Known limits
------------

These follow from the design as built and are not misses of a stated target:

* A release part keeps the head of the request stage until its releases are
  answered, so a release at DEVICE or SYSTEM scope stops every requester behind
  it for a round trip to memory. No throughput is specified for releases.
* Lines share 64 buckets of passed-request counts. A fetch, write or drop of the
  unit can wait for passed requests of another line of its bucket, and plain
  requests of the whole bucket are held meanwhile.
* At most 256 passed requests can be outstanding at the slice (the tag pool).
  The slice's stream use case needs 128.
* While results of the unit wait, the response port alternates between them and
  the slice's answers, so a passed answer can take two cycles instead of one.
* The hold queue (16 records of 1,163 bits) is placed by the RAM wrapper on 26
  fakeregfile_32x46 macros, half of whose rows are unused.
