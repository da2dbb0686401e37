// Fence engine testbench: directed cases and random traffic against a reference model.
module tb;
  import bzm_pkg::*;

  localparam int unsigned ACK_DEPTH = 4;  // acknowledgments given at T2 that may wait
  localparam int unsigned RANDOM_CYCLES_DEFAULT = 20000;
  localparam int unsigned DRAIN_CYCLES = 3000;
  localparam int unsigned ACK_LATENCY_LIMIT = 5000;
  // Finished fences are answered fairly: none waits behind more than this many others.
  localparam int unsigned ACK_OVERTAKE_LIMIT = 2 * (FENCES + ACK_DEPTH);
  localparam int unsigned MAX_ENTRIES = ENTRIES;

  // DUT PORTS
  logic                           clk;
  logic                           rst_n;
  merge_mode_e                    merge_mode;  // mode the fence at T2 was accepted in
  logic                           wr_accept_valid;
  logic          [  REQ_ID_W-1:0] wr_accept_id;
  logic                           rel_accept_valid;
  logic          [  REQ_ID_W-1:0] rel_accept_id;
  colour_t       [REQUESTERS-1:0] colours;
  logic          [REQUESTERS-1:0] rel_room;
  logic                           wr_done_t2_valid;
  write_done_t                    wr_done_t2;
  logic                           wr_done_b_valid;
  write_done_t                    wr_done_b;
  logic                           t2_fence_valid;
  fence_req_t                     t2_fence;
  fence_result_t                  t2_fence_result;
  logic                           alloc_valid;
  scope_e                         alloc_scope;
  logic                           fill_done_valid;
  fill_done_t                     fill_done;
  fence_mark_t                    fence_close;
  fence_mark_t                    fence_mark;
  logic          [   EPOCH_W-1:0] epoch;
  logic                           scrub_ok;
  logic          [REQUESTERS-1:0] rel_pending;
  logic                           slot_free;
  logic          [           2:0] ack_free;
  logic          [           2:0] unfilled_zero;
  logic                           rsp_valid;
  rsp_head_t                      rsp;
  logic                           rsp_ready;
  logic          [     FENCE_W:0] acq_waiting;

  bzm_scope u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_wr_accept_valid (wr_accept_valid),
      .i_wr_accept_id    (wr_accept_id),
      .i_rel_accept_valid(rel_accept_valid),
      .i_rel_accept_id   (rel_accept_id),
      .o_colours         (colours),
      .o_rel_room        (rel_room),
      .i_wr_done_t2_valid(wr_done_t2_valid),
      .i_wr_done_t2      (wr_done_t2),
      .i_wr_done_b_valid (wr_done_b_valid),
      .i_wr_done_b       (wr_done_b),
      .i_wr_done_drop_valid(1'b0),
      .i_wr_done_drop    ('0),
      .i_t2_fence_valid  (t2_fence_valid),
      .i_t2_fence        (t2_fence),
      .o_t2_fence_result (t2_fence_result),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_scope     (alloc_scope),
      .i_fill_done_valid (fill_done_valid),
      .i_fill_done       (fill_done),
      .o_close           (fence_close),
      .o_mark            (fence_mark),
      .o_epoch           (epoch),
      .i_scrub_ok        (scrub_ok),
      .o_rel_pending     (rel_pending),
      .o_slot_free       (slot_free),
      .o_ack_free        (ack_free),
      .o_unfilled_zero   (unfilled_zero),
      .o_rsp_valid       (rsp_valid),
      .o_rsp             (rsp),
      .i_rsp_ready       (rsp_ready),
      .o_acq_waiting     (acq_waiting)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE MODEL STATE
  typedef struct {
    bit                 acquire;
    bit [REQ_ID_W-1:0]  id;
    bit [TXN_TAG_W-1:0] tag;
    bit                 holds_slot;
    int                 slot;         // acquires only, as marked
    bit [COLOUR_W-1:0]  colour;       // releases: the colour waited on
    bit [ENTRIES-1:0]   waits;        // acquires: entries not yet filled
    bit                 ready;
    bit                 error;
    int                 ready_cycle;
    int                 ready_acks;   // acknowledgments sent when it finished
  } fence_rec_t;

  typedef struct {
    bit [REQ_ID_W-1:0] id;
    bit [COLOUR_W-1:0] colour;
  } write_rec_t;

  // a release accepted at the port that has not yet been taken at T2
  typedef struct {
    bit [TXN_TAG_W-1:0] tag;
    bit [COLOUR_W-1:0]  colour;
  } release_t;

  bit         [ COLOUR_W-1:0] m_colour            [  REQUESTERS];
  int                         m_wcount            [  REQUESTERS] [COLOURS];
  bit                         m_werr              [  REQUESTERS] [COLOURS];
  bit                         m_rel_pending       [  REQUESTERS];
  int                         m_rel_out           [  REQUESTERS];
  release_t                   m_rel_queue         [  REQUESTERS] [      $];
  bit         [  EPOCH_W-1:0] m_epoch;
  fence_rec_t                 m_fences            [           $];
  write_rec_t                 m_writes            [           $];

  // entries as the MSHR file would hold them
  bit                         ent_valid           [     ENTRIES];
  scope_e                     ent_scope           [     ENTRIES];
  bit         [   FENCES-1:0] ent_mask            [     ENTRIES];

  int                         errors;
  int                         cycle_count;
  bit         [TXN_TAG_W-1:0] next_tag;

  // answers by tag, for the directed cases
  bit                         answered            [2**TXN_TAG_W];
  bit                         answer_error        [2**TXN_TAG_W];

  // STAGED STIMULUS FOR ONE CYCLE
  bit                         st_fence_valid;
  bit                         st_fence_acquire;
  scope_e                     st_fence_scope;
  bit         [ REQ_ID_W-1:0] st_fence_id;
  bit                         st_alloc_valid;
  scope_e                     st_alloc_scope;
  bit                         st_fill_valid;
  int                         st_fill_entry;
  bit                         st_accept_valid;
  bit         [ REQ_ID_W-1:0] st_accept_id;
  bit                         st_rel_accept_valid;
  bit         [ REQ_ID_W-1:0] st_rel_accept_id;
  bit                         st_done_t2_valid;
  int                         st_done_t2_index;
  bit                         st_done_t2_error;
  bit                         st_done_b_valid;
  int                         st_done_b_index;
  bit                         st_done_b_error;
  bit                         st_rsp_ready;
  bit                         st_scrub_ok;

  // last cycle, for directed checks
  bit                         last_accept;
  wake_e                      last_wake;
  bit                         last_marked;
  int                         acks_seen;

  // response offered but not taken, must stay the same
  bit                         held_valid;
  rsp_head_t                  held_rsp;

  // HELPERS
  function automatic void fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle_count, msg);
  endfunction

  function automatic bit covered(input scope_e entry_scope, input scope_e fence_scope,
                                 input merge_mode_e mode);
    return mode == MODE_CONSERVATIVE || mode == merge_mode_e'(2'd3) || entry_scope >= fence_scope;
  endfunction

  function automatic int entry_count();
    int n = 0;
    for (int e = 0; e < ENTRIES; e++) n += ent_valid[e];
    return n;
  endfunction

  function automatic int free_entry();
    int start = $urandom_range(ENTRIES - 1);
    for (int k = 0; k < ENTRIES; k++) begin
      if (!ent_valid[(start+k)%ENTRIES]) return (start + k) % ENTRIES;
    end
    return -1;
  endfunction

  function automatic int valid_entry();
    int start = $urandom_range(ENTRIES - 1);
    for (int k = 0; k < ENTRIES; k++) begin
      if (ent_valid[(start+k)%ENTRIES]) return (start + k) % ENTRIES;
    end
    return -1;
  endfunction

  function automatic int busy_slots();
    int n = 0;
    foreach (m_fences[i]) n += m_fences[i].holds_slot;
    return n;
  endfunction

  function automatic int queued_acks();
    int n = 0;
    foreach (m_fences[i]) n += !m_fences[i].holds_slot;
    return n;
  endfunction

  function automatic int waiting_acquires();
    int n = 0;
    foreach (m_fences[i]) n += m_fences[i].acquire && m_fences[i].holds_slot && !m_fences[i].ready;
    return n;
  endfunction

  function automatic int queued_releases();
    int n = 0;
    for (int r = 0; r < REQUESTERS; r++) n += m_rel_queue[r].size();
    return n;
  endfunction

  // a requester with a release waiting for T2, searched from a random start
  function automatic int release_at_t2(input int range);
    int start = $urandom_range(range - 1);
    for (int k = 0; k < range; k++) begin
      if (m_rel_queue[(start+k)%range].size() > 0) return (start + k) % range;
    end
    return -1;
  endfunction

  task automatic clear_stage();
    st_fence_valid      = 0;
    st_fence_acquire    = 0;
    st_fence_scope      = SCOPE_DIE;
    st_fence_id         = '0;
    st_alloc_valid      = 0;
    st_alloc_scope      = SCOPE_DIE;
    st_fill_valid       = 0;
    st_fill_entry       = 0;
    st_accept_valid     = 0;
    st_accept_id        = '0;
    st_rel_accept_valid = 0;
    st_rel_accept_id    = '0;
    st_done_t2_valid    = 0;
    st_done_t2_index    = 0;
    st_done_t2_error    = 0;
    st_done_b_valid     = 0;
    st_done_b_index     = 0;
    st_done_b_error     = 0;
    st_rsp_ready        = 1;
    st_scrub_ok         = 1;
  endtask

  task automatic model_reset();
    for (int r = 0; r < REQUESTERS; r++) begin
      m_colour[r]      = 0;
      m_rel_pending[r] = 0;
      m_rel_out[r]     = 0;
      m_rel_queue[r].delete();
      for (int c = 0; c < COLOURS; c++) begin
        m_wcount[r][c] = 0;
        m_werr[r][c]   = 0;
      end
    end
    for (int e = 0; e < ENTRIES; e++) begin
      ent_valid[e] = 0;
      ent_mask[e]  = '0;
      ent_scope[e] = SCOPE_DIE;
    end
    m_epoch = '0;
    m_fences.delete();
    m_writes.delete();
    held_valid = 0;
  endtask

  task automatic idle_inputs();
    wr_accept_valid  = 0;
    wr_accept_id     = '0;
    rel_accept_valid = 0;
    rel_accept_id    = '0;
    wr_done_t2_valid = 0;
    wr_done_t2       = '0;
    wr_done_b_valid  = 0;
    wr_done_b        = '0;
    t2_fence_valid   = 0;
    t2_fence         = '0;
    alloc_valid      = 0;
    alloc_scope      = SCOPE_DIE;
    fill_done_valid  = 0;
    fill_done        = '0;
    rsp_ready        = 1;
    scrub_ok         = 1;
  endtask

  // Reset for the given number of cycles, from the cycle after the current one.
  task automatic apply_reset(input int cycles);
    idle_inputs();
    rst_n = 0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1;
    model_reset();
  endtask

  // ONE CYCLE: DRIVE, CHECK, UPDATE THE MODEL
  task automatic run_cycle();
    bit                       exp_accept;
    wake_e                    exp_wake;
    bit                       exp_slot;
    int                       wait_count;
    bit         [ENTRIES-1:0] wait_set;
    bit                       imm_error;
    release_t                 rel_head;
    release_t                 accepted_release;
    write_rec_t               done_t2_rec;
    write_rec_t               done_b_rec;
    bit                       sent;
    int                       sent_index;

    // drive
    // A release at T2 is the oldest one its requester has accepted and not yet had taken.
    rel_head = '{tag: next_tag, colour: '0};
    if (st_fence_valid && !st_fence_acquire) begin
      if (m_rel_queue[st_fence_id].size() == 0) begin
        fail($sformatf("stimulus: release of requester %0d at T2 was never accepted", st_fence_id));
        st_fence_valid = 0;
      end else begin
        rel_head = m_rel_queue[st_fence_id][0];
      end
    end
    t2_fence_valid   = st_fence_valid;
    t2_fence.op      = st_fence_acquire ? OP_ACQUIRE : OP_RELEASE;
    t2_fence.scope   = st_fence_scope;
    t2_fence.id      = st_fence_id;
    t2_fence.tag     = rel_head.tag;
    t2_fence.colour  = rel_head.colour;
    t2_fence.wait_all = merge_mode == MODE_CONSERVATIVE || merge_mode == merge_mode_e'(2'd3);
    alloc_valid      = st_alloc_valid;
    alloc_scope      = st_alloc_scope;
    fill_done_valid  = st_fill_valid;
    fill_done.entry  = ENTRY_W'(st_fill_entry);
    fill_done.scope  = ent_scope[st_fill_entry];
    fill_done.error  = 1'b0;
    wr_accept_valid  = st_accept_valid;
    wr_accept_id     = st_accept_id;
    rel_accept_valid = st_rel_accept_valid;
    rel_accept_id    = st_rel_accept_id;
    wr_done_t2_valid = st_done_t2_valid;
    if (st_done_t2_valid) begin
      done_t2_rec       = m_writes[st_done_t2_index];
      wr_done_t2.id     = done_t2_rec.id;
      wr_done_t2.colour = done_t2_rec.colour;
      wr_done_t2.error  = st_done_t2_error;
    end
    wr_done_b_valid = st_done_b_valid;
    if (st_done_b_valid) begin
      done_b_rec       = m_writes[st_done_b_index];
      wr_done_b.id     = done_b_rec.id;
      wr_done_b.colour = done_b_rec.colour;
      wr_done_b.error  = st_done_b_error;
    end
    rsp_ready = st_rsp_ready;
    scrub_ok  = st_scrub_ok;
    #1;

    // An entry filled in the marking cycle carries the new slot, as the MSHR file does.
    fill_done.wait_mask = ent_mask[st_fill_entry];
    if (fence_mark.valid && covered(ent_scope[st_fill_entry], fence_mark.scope, merge_mode)) begin
      fill_done.wait_mask[fence_mark.slot] = 1'b1;
    end
    #1;

    // state outputs
    for (int r = 0; r < REQUESTERS; r++) begin
      if (colours[r] !== m_colour[r]) fail($sformatf("colour of requester %0d", r));
      if (rel_pending[r] !== m_rel_pending[r])
        fail($sformatf("release pending of requester %0d", r));
      if (rel_room[r] !== (m_rel_out[r] < COLOURS - 1))
        fail($sformatf("release room of requester %0d with %0d outstanding", r, m_rel_out[r]));
    end
    if (epoch !== m_epoch) fail($sformatf("epoch %0d, expected %0d", epoch, m_epoch));
    if (slot_free !== (busy_slots() < FENCES && queued_acks() < ACK_DEPTH)) begin
      fail(
          $sformatf(
          "slot free %0b with %0d busy slots and %0d queued", slot_free, busy_slots(), queued_acks()
          ));
    end
    if (32'(ack_free) != ACK_DEPTH - queued_acks()) begin
      fail($sformatf("%0d free acknowledgment places with %0d queued", ack_free, queued_acks()));
    end
    if (32'(acq_waiting) != waiting_acquires()) begin
      fail($sformatf("acquires waiting %0d, expected %0d", acq_waiting, waiting_acquires()));
    end
    for (int s = 0; s < 3; s++) begin
      bit none = 1;
      for (int e = 0; e < ENTRIES; e++) begin
        if (ent_valid[e] && ent_scope[e] >= scope_e'(s)) none = 0;
      end
      if (unfilled_zero[s] !== none) begin
        fail($sformatf("no unfilled entry of scope %0d or wider is %0b, expected %0b", s,
                       unfilled_zero[s], none));
      end
    end

    // expected fence result
    exp_accept = 0;
    exp_wake   = WAKE_FENCE;
    exp_slot   = 0;
    wait_set   = '0;
    imm_error  = 0;
    if (st_fence_valid && st_fence_acquire) begin
      for (int e = 0; e < ENTRIES; e++) begin
        wait_set[e] = ent_valid[e] && covered(ent_scope[e], st_fence_scope, merge_mode);
      end
      wait_count = $countones(wait_set);
      if (st_fence_scope != SCOPE_DIE && !st_scrub_ok) begin
        exp_wake = WAKE_SCRUB;
      end else if (wait_count == 0) begin
        exp_accept = queued_acks() < ACK_DEPTH;
      end else begin
        exp_accept = busy_slots() < FENCES;
        exp_slot   = 1;
      end
    end else if (st_fence_valid) begin
      if (m_rel_pending[st_fence_id]) begin
        exp_wake = WAKE_RELEASE;
      end else if (m_wcount[st_fence_id][rel_head.colour] == 0) begin
        exp_accept = queued_acks() < ACK_DEPTH;
        imm_error  = m_werr[st_fence_id][rel_head.colour];
      end else begin
        exp_accept = busy_slots() < FENCES;
        exp_slot   = 1;
      end
    end

    if (st_fence_valid) begin
      if (t2_fence_result.accept !== exp_accept) begin
        fail($sformatf(
             "fence %s id %0d scope %0d: accept %0b, expected %0b",
             st_fence_acquire ? "acquire" : "release",
             st_fence_id,
             st_fence_scope,
             t2_fence_result.accept,
             exp_accept
             ));
      end else if (!exp_accept && t2_fence_result.wake !== exp_wake) begin
        fail($sformatf(
             "fence replays on %s, expected %s", t2_fence_result.wake.name(), exp_wake.name()));
      end
    end
    last_accept = t2_fence_result.accept;
    last_wake   = t2_fence_result.wake;
    last_marked = fence_mark.valid;

    // close and mark
    if (fence_close.valid !== (st_fence_valid && st_fence_acquire && exp_accept)) begin
      fail("close valid");
    end else if (fence_close.valid && (fence_close.scope !== st_fence_scope
                 || fence_close.all !== (merge_mode == MODE_CONSERVATIVE
                                         || merge_mode == merge_mode_e'(2'd3)))) begin
      fail("close scope or all");
    end
    if (fence_mark.valid !== (st_fence_valid && st_fence_acquire && exp_accept && exp_slot)) begin
      fail("mark valid");
    end else if (fence_mark.valid) begin
      if (fence_mark.scope !== st_fence_scope || fence_mark.all !== (merge_mode == MODE_CONSERVATIVE || merge_mode == merge_mode_e'(2'd3))) begin
        fail("mark scope or all");
      end
      foreach (m_fences[i]) begin
        if (m_fences[i].acquire && m_fences[i].holds_slot && m_fences[i].slot == int'(fence_mark.slot)) begin
          fail($sformatf("mark names slot %0d, which is held", fence_mark.slot));
        end
      end
    end

    // response
    sent       = 0;
    sent_index = -1;
    if (held_valid && (!rsp_valid || rsp !== held_rsp)) fail("response changed while waiting");
    if (rsp_valid === 1'b1) begin
      foreach (m_fences[i]) begin
        if (sent_index < 0 && m_fences[i].ready && m_fences[i].id == rsp.id
            && m_fences[i].tag == rsp.tag
            && m_fences[i].acquire == (rsp.op == RSP_ACQUIRE_ACK)) begin
          sent_index = i;
        end
      end
      if (rsp.op != RSP_ACQUIRE_ACK && rsp.op != RSP_RELEASE_ACK) begin
        fail("response op");
      end else if (sent_index < 0) begin
        fail($sformatf("response for id %0d tag %0d matches no finished fence", rsp.id, rsp.tag));
      end else if (rsp.error !== m_fences[sent_index].error) begin
        fail($sformatf(
             "response error %0b for id %0d tag %0d, expected %0b",
             rsp.error,
             rsp.id,
             rsp.tag,
             m_fences[sent_index].error
             ));
      end
      sent = rsp_ready && sent_index >= 0;
      if (rsp_ready) begin
        answered[rsp.tag]     = 1;
        answer_error[rsp.tag] = rsp.error;
      end
    end
    held_valid = rsp_valid === 1'b1 && !rsp_ready;
    held_rsp   = rsp;

    // MODEL UPDATE
    if (sent) begin
      acks_seen++;
      if (!m_fences[sent_index].acquire) begin
        m_rel_pending[m_fences[sent_index].id] = 0;
        m_rel_out[m_fences[sent_index].id]--;
      end
      m_fences.delete(sent_index);
    end

    // writes
    if (st_accept_valid) begin
      m_writes.push_back('{id: st_accept_id, colour: m_colour[st_accept_id]});
      m_wcount[st_accept_id][m_colour[st_accept_id]]++;
    end
    if (st_fence_valid && !st_fence_acquire && exp_accept && !exp_slot) begin
      m_werr[st_fence_id][rel_head.colour] = 0;
    end
    if (st_done_t2_valid) begin
      m_wcount[done_t2_rec.id][done_t2_rec.colour]--;
      if (st_done_t2_error) m_werr[done_t2_rec.id][done_t2_rec.colour] = 1;
    end
    if (st_done_b_valid) begin
      m_wcount[done_b_rec.id][done_b_rec.colour]--;
      if (st_done_b_error) m_werr[done_b_rec.id][done_b_rec.colour] = 1;
    end
    if (st_done_t2_valid && st_done_b_valid) begin
      m_writes.delete(st_done_t2_index > st_done_b_index ? st_done_t2_index : st_done_b_index);
      m_writes.delete(st_done_t2_index > st_done_b_index ? st_done_b_index : st_done_t2_index);
    end else if (st_done_t2_valid) begin
      m_writes.delete(st_done_t2_index);
    end else if (st_done_b_valid) begin
      m_writes.delete(st_done_b_index);
    end

    // fence taken
    if (st_fence_valid && exp_accept) begin
      fence_rec_t rec;
      rec.acquire     = st_fence_acquire;
      rec.id          = st_fence_id;
      rec.tag         = rel_head.tag;
      rec.holds_slot  = exp_slot;
      rec.slot        = exp_slot && st_fence_acquire ? int'(fence_mark.slot) : -1;
      rec.colour      = rel_head.colour;
      rec.waits       = wait_set;
      rec.ready       = !exp_slot;
      rec.error       = imm_error;
      rec.ready_cycle = cycle_count;
      rec.ready_acks  = acks_seen;
      m_fences.push_back(rec);
      if (st_fence_acquire) begin
        answered[next_tag] = 0;
        next_tag++;
        if (st_fence_scope != SCOPE_DIE) m_epoch++;
        for (int e = 0; e < ENTRIES; e++) begin
          if (exp_slot && wait_set[e]) ent_mask[e][fence_mark.slot] = 1'b1;
        end
      end else begin
        void'(m_rel_queue[st_fence_id].pop_front());
        m_rel_pending[st_fence_id] = 1;
      end
    end

    // release accepted at the port: it takes the current colour and moves it on
    if (st_rel_accept_valid) begin
      accepted_release.tag    = next_tag;
      accepted_release.colour = m_colour[st_rel_accept_id];
      m_rel_queue[st_rel_accept_id].push_back(accepted_release);
      m_colour[st_rel_accept_id]++;
      m_rel_out[st_rel_accept_id]++;
      answered[next_tag] = 0;
      next_tag++;
    end

    // entries
    if (st_fill_valid) begin
      ent_valid[st_fill_entry] = 0;
      ent_mask[st_fill_entry]  = '0;
      foreach (m_fences[i]) m_fences[i].waits[st_fill_entry] = 1'b0;
    end
    if (st_alloc_valid) begin
      int e = free_entry();
      ent_valid[e] = 1;
      ent_scope[e] = st_alloc_scope;
      ent_mask[e]  = '0;
    end

    // fences that finish waiting
    foreach (m_fences[i]) begin
      if (!m_fences[i].ready) begin
        if (m_fences[i].acquire && m_fences[i].waits == '0) begin
          m_fences[i].ready       = 1;
          m_fences[i].ready_cycle = cycle_count;
          m_fences[i].ready_acks  = acks_seen;
        end else if (!m_fences[i].acquire && m_wcount[m_fences[i].id][m_fences[i].colour] == 0) begin
          m_fences[i].ready                          = 1;
          m_fences[i].ready_cycle                    = cycle_count;
          m_fences[i].ready_acks                     = acks_seen;
          m_fences[i].error                          = m_werr[m_fences[i].id][m_fences[i].colour];
          m_werr[m_fences[i].id][m_fences[i].colour] = 0;
        end
      end else if (cycle_count - m_fences[i].ready_cycle > ACK_LATENCY_LIMIT
                   || acks_seen - m_fences[i].ready_acks > ACK_OVERTAKE_LIMIT) begin
        fail($sformatf(
             "acknowledgment for id %0d tag %0d not sent after %0d cycles and %0d others",
             m_fences[i].id,
             m_fences[i].tag,
             cycle_count - m_fences[i].ready_cycle,
             acks_seen - m_fences[i].ready_acks
             ));
        m_fences[i].ready_cycle = cycle_count;
        m_fences[i].ready_acks  = acks_seen;
      end
    end

    cycle_count++;
    @(posedge clk);
    #1;
    clear_stage();
  endtask

  // RANDOM STIMULUS
  int p_fence;
  int p_alloc;
  int p_fill;
  int p_accept;
  int p_release;
  int p_done;
  int p_ready;
  int p_scrub;
  int id_range;
  int entry_limit;

  task automatic random_stage();
    clear_stage();
    if ($urandom_range(99) < p_fence) begin
      int id = $urandom_range(99) < 60 ? -1 : release_at_t2(id_range);
      st_fence_valid   = 1;
      st_fence_acquire = id < 0;
      st_fence_scope   = scope_e'($urandom_range(2));
      st_fence_id      = id < 0 ? REQ_ID_W'($urandom_range(id_range - 1)) : REQ_ID_W'(id);
      // a mode write between the acceptances of two fences
      if ($urandom_range(3) == 0) merge_mode = merge_mode_e'($urandom_range(3));
    end else if ($urandom_range(99) < p_alloc && entry_count() < entry_limit) begin
      st_alloc_valid = 1;
      st_alloc_scope = scope_e'($urandom_range(2));
    end
    if ($urandom_range(99) < p_fill && entry_count() > 0) begin
      st_fill_valid = 1;
      st_fill_entry = valid_entry();
    end
    // The port takes one request a cycle, so a write and a release are never accepted together.
    if ($urandom_range(99) < p_accept) begin
      st_accept_id    = REQ_ID_W'($urandom_range(id_range - 1));
      st_accept_valid = m_wcount[st_accept_id][m_colour[st_accept_id]] < 200;
    end else if ($urandom_range(99) < p_release) begin
      st_rel_accept_id    = REQ_ID_W'($urandom_range(id_range - 1));
      st_rel_accept_valid = m_rel_out[st_rel_accept_id] < COLOURS - 1;
    end
    if ($urandom_range(99) < p_done && m_writes.size() > 0) begin
      st_done_t2_valid = 1;
      st_done_t2_index = $urandom_range(m_writes.size() - 1);
      st_done_t2_error = $urandom_range(99) < 3;
    end
    if ($urandom_range(99) < p_done && m_writes.size() > 1) begin
      st_done_b_valid = 1;
      st_done_b_index = $urandom_range(m_writes.size() - 1);
      st_done_b_error = $urandom_range(99) < 10;
      if (st_done_t2_valid && st_done_b_index == st_done_t2_index) st_done_b_valid = 0;
    end
    st_rsp_ready = $urandom_range(99) < p_ready;
    st_scrub_ok  = $urandom_range(99) < p_scrub;
  endtask

  // Everything outstanding is completed and every finished fence must be answered.
  task automatic drain(input string name);
    int n;
    for (
        n = 0;
        n < DRAIN_CYCLES && (m_fences.size() > 0 || m_writes.size() > 0 || entry_count() > 0
                             || queued_releases() > 0);
        n++
    ) begin
      clear_stage();
      if (entry_count() > 0 && n % 2 == 0) begin
        st_fill_valid = 1;
        st_fill_entry = valid_entry();
      end
      if (m_writes.size() > 0) begin
        st_done_b_valid = 1;
        st_done_b_index = 0;
      end
      if (queued_releases() > 0) begin
        st_fence_valid = 1;
        st_fence_id    = REQ_ID_W'(release_at_t2(REQUESTERS));
      end
      run_cycle();
    end
    if (m_fences.size() > 0 || queued_releases() > 0) begin
      fail($sformatf(
           "%s: %0d fences and %0d releases still unanswered after the drain",
           name,
           m_fences.size(),
           queued_releases()
           ));
    end
  endtask

  task automatic expect_true(input bit condition, input string msg);
    if (!condition) fail(msg);
  endtask

  task automatic fence(input bit acquire, input scope_e scope, input int id);
    st_fence_valid   = 1;
    st_fence_acquire = acquire;
    st_fence_scope   = scope;
    st_fence_id      = REQ_ID_W'(id);
  endtask

  task automatic allocate(input scope_e scope);
    clear_stage();
    st_alloc_valid = 1;
    st_alloc_scope = scope;
    run_cycle();
  endtask

  function automatic int entry_of_scope(input scope_e scope);
    for (int e = 0; e < ENTRIES; e++) begin
      if (ent_valid[e] && ent_scope[e] == scope) return e;
    end
    return -1;
  endfunction

  // DIRECTED CASES
  task automatic case_same_cycle_fill();
    int entry;
    merge_mode = MODE_SCOPED;
    allocate(SCOPE_DEVICE);
    allocate(SCOPE_DEVICE);

    // the acquire marks two entries while one of them fills
    entry = entry_of_scope(SCOPE_DEVICE);
    clear_stage();
    fence(1, SCOPE_DEVICE, 3);
    st_fill_valid = 1;
    st_fill_entry = entry;
    run_cycle();
    expect_true(last_accept && last_marked, "same-cycle fill: acquire did not take a slot");
    expect_true(waiting_acquires() == 1, "same-cycle fill: acquire should wait for one entry");
    repeat (3) run_cycle();
    expect_true(acks_seen == 0, "same-cycle fill: acknowledged before the second fill");

    // the only entry fills in the marking cycle
    entry = entry_of_scope(SCOPE_DEVICE);
    clear_stage();
    st_fill_valid = 1;
    st_fill_entry = entry;
    run_cycle();
    allocate(SCOPE_SYSTEM);
    clear_stage();
    fence(1, SCOPE_SYSTEM, 4);
    st_fill_valid = 1;
    st_fill_entry = entry_of_scope(SCOPE_SYSTEM);
    run_cycle();
    expect_true(last_accept && last_marked, "same-cycle fill: single-entry acquire took no slot");
    expect_true(waiting_acquires() == 0, "same-cycle fill: single-entry acquire still waits");
    repeat (4) run_cycle();
    expect_true(acks_seen == 2, "same-cycle fill: acknowledgments missing");
  endtask

  task automatic case_narrow_entries();
    int acks;
    merge_mode = MODE_SCOPED;
    repeat (3) allocate(SCOPE_DIE);
    acks = acks_seen;
    clear_stage();
    fence(1, SCOPE_DEVICE, 9);
    run_cycle();
    expect_true(last_accept && !last_marked, "narrow entries: device acquire did not finish at T2");
    run_cycle();
    expect_true(acks_seen == acks + 1, "narrow entries: acknowledgment not sent in the next cycle");

    merge_mode = MODE_CONSERVATIVE;
    clear_stage();
    fence(1, SCOPE_DEVICE, 10);
    run_cycle();
    expect_true(last_accept && last_marked, "conservative: device acquire did not wait");

    merge_mode = MODE_NO_MERGE;
    clear_stage();
    fence(1, SCOPE_SYSTEM, 11);
    run_cycle();
    expect_true(last_accept && !last_marked, "no-merge: system acquire waited on narrower entries");
  endtask

  task automatic accept_write(input int id);
    clear_stage();
    st_accept_valid = 1;
    st_accept_id    = REQ_ID_W'(id);
    run_cycle();
  endtask

  task automatic accept_release(input int id, output bit [TXN_TAG_W-1:0] tag);
    clear_stage();
    st_rel_accept_valid = 1;
    st_rel_accept_id    = REQ_ID_W'(id);
    run_cycle();
    tag = m_rel_queue[id][$].tag;
  endtask

  // the requester's oldest accepted release passes T2
  task automatic release_t2(input int id);
    clear_stage();
    fence(0, SCOPE_DEVICE, id);
    run_cycle();
  endtask

  function automatic int oldest_write(input int id);
    foreach (m_writes[i]) if (m_writes[i].id == REQ_ID_W'(id)) return i;
    return -1;
  endfunction

  function automatic int newest_write(input int id);
    for (int i = m_writes.size() - 1; i >= 0; i--) if (m_writes[i].id == REQ_ID_W'(id)) return i;
    return -1;
  endfunction

  task automatic write_b(input int index, input bit error);
    clear_stage();
    if (index < 0) begin
      fail("stimulus: no write to complete");
    end else begin
      st_done_b_valid = 1;
      st_done_b_index = index;
      st_done_b_error = error;
    end
    run_cycle();
  endtask

  task automatic case_release_error();
    bit [TXN_TAG_W-1:0] first;
    bit [TXN_TAG_W-1:0] second;
    accept_write(5);
    accept_write(5);
    accept_release(5, first);
    release_t2(5);
    expect_true(last_accept, "release: not taken");
    expect_true(rel_pending[5], "release: not pending");
    accept_release(5, second);
    release_t2(5);
    expect_true(!last_accept && last_wake == WAKE_RELEASE, "release: second release not held");
    write_b(oldest_write(5), 1);
    clear_stage();
    st_done_t2_valid = 1;
    st_done_t2_index = oldest_write(5);
    run_cycle();
    repeat (4) run_cycle();
    expect_true(answered[first] && answer_error[first], "release: failed write not reported");
    expect_true(!rel_pending[5], "release: still pending after its writes");
    release_t2(5);
    expect_true(last_accept, "release: clean release not taken at T2");
    repeat (3) run_cycle();
    expect_true(answered[second] && !answer_error[second], "release: error reported twice");
    expect_true(!rel_pending[5], "release: clean release still pending after its answer");
  endtask

  // Release R1, a write two cycles later (as R1 passes T2), then R2: R2 waits for the write.
  task automatic case_release_queued_write();
    bit [TXN_TAG_W-1:0] first;
    bit [TXN_TAG_W-1:0] second;
    accept_release(9, first);
    clear_stage();
    run_cycle();
    clear_stage();
    fence(0, SCOPE_DEVICE, 9);
    st_accept_valid = 1;
    st_accept_id    = 9;
    run_cycle();
    expect_true(last_accept, "queued write: first release not taken at T2");
    accept_release(9, second);
    clear_stage();
    run_cycle();
    expect_true(answered[first] && !answer_error[first],
                "queued write: first release not answered");
    release_t2(9);
    expect_true(last_accept && rel_pending[9], "queued write: second release not taken");
    repeat (20) run_cycle();
    expect_true(!answered[second], "queued write: second release answered before the write");
    write_b(oldest_write(9), 0);
    repeat (4) run_cycle();
    expect_true(answered[second] && !answer_error[second],
                "queued write: second release not answered after the write");
  endtask

  // U, R0 (waits for U), R1 (held behind R0), a failing write W, R2: only R2 reports the error.
  task automatic case_release_error_attribution();
    bit [TXN_TAG_W-1:0] release0;
    bit [TXN_TAG_W-1:0] release1;
    bit [TXN_TAG_W-1:0] release2;
    accept_write(9);
    accept_release(9, release0);
    accept_release(9, release1);
    release_t2(9);
    expect_true(last_accept && rel_pending[9], "attribution: first release not waiting");
    accept_write(9);
    release_t2(9);
    expect_true(!last_accept && last_wake == WAKE_RELEASE, "attribution: second release not held");
    accept_release(9, release2);
    expect_true(!rel_room[9] && rel_room[8], "attribution: room for a fourth release");
    write_b(newest_write(9), 1);
    release_t2(9);
    expect_true(!last_accept && last_wake == WAKE_RELEASE, "attribution: second release passed");
    write_b(oldest_write(9), 0);
    repeat (4) run_cycle();
    expect_true(answered[release0] && !answer_error[release0],
                "attribution: first release not answered cleanly");
    release_t2(9);
    expect_true(last_accept, "attribution: second release not answered at T2");
    repeat (4) run_cycle();
    expect_true(answered[release1] && !answer_error[release1],
                "attribution: second release took the later write's error");
    release_t2(9);
    expect_true(last_accept, "attribution: third release not answered at T2");
    repeat (4) run_cycle();
    expect_true(answered[release2] && answer_error[release2],
                "attribution: third release lost its write's error");
    expect_true(rel_room[9], "attribution: no room with every release answered");
  endtask

  // At most COLOURS-1 releases outstanding per requester, and the colour wraps.
  task automatic case_release_room();
    bit      [TXN_TAG_W-1:0] tag;
    bit      [TXN_TAG_W-1:0] first;
    colour_t                 start;
    start = colours[12];
    accept_write(12);
    accept_release(12, first);
    for (int k = 1; k < COLOURS - 1; k++) accept_release(12, tag);
    expect_true(!rel_room[12] && rel_room[13], "room: no limit after three releases");
    expect_true(colours[12] == colour_t'(start + COLOURS - 1), "room: colour not advanced");
    write_b(oldest_write(12), 0);
    for (int n = 0; n < 40 && !answered[first]; n++) release_t2(12);
    run_cycle();
    expect_true(answered[first] && rel_room[12], "room: no room after the first answer");
    accept_release(12, tag);
    expect_true(colours[12] == start && !rel_room[12], "room: colour did not wrap");
  endtask

  // Write events reach the counters a cycle late. A release at T2 must still see
  // a write accepted two cycles before it, and must not wait for a write that
  // finished in the cycle before.
  task automatic case_release_event_timing();
    bit [TXN_TAG_W-1:0] first;
    bit [TXN_TAG_W-1:0] second;
    accept_write(17);
    accept_release(17, first);
    release_t2(17);
    expect_true(last_accept && rel_pending[17], "event timing: release not taken");
    run_cycle();
    expect_true(!answered[first], "event timing: release answered before its write");
    write_b(oldest_write(17), 0);
    run_cycle();
    run_cycle();
    expect_true(answered[first], "event timing: release not answered two cycles after its write");
    accept_write(18);
    accept_release(18, second);
    write_b(oldest_write(18), 1);
    release_t2(18);
    expect_true(last_accept, "event timing: release after its last write not taken");
    run_cycle();
    expect_true(answered[second] && answer_error[second],
                "event timing: release after its last write not answered at T2 with the error");
  endtask

  task automatic case_slots_full();
    merge_mode = MODE_SCOPED;
    allocate(SCOPE_SYSTEM);
    for (int f = 0; f < FENCES; f++) begin
      clear_stage();
      fence(1, SCOPE_DIE, f);
      run_cycle();
      expect_true(last_accept && last_marked, "slots full: acquire took no slot");
    end
    expect_true(!slot_free, "slots full: slot free with every slot busy");
    clear_stage();
    fence(1, SCOPE_DEVICE, 20);
    run_cycle();
    expect_true(!last_accept && last_wake == WAKE_FENCE, "slots full: extra acquire not refused");
    clear_stage();
    st_fill_valid = 1;
    st_fill_entry = entry_of_scope(SCOPE_SYSTEM);
    run_cycle();
    expect_true(acq_waiting == 0, "slots full: acquires still waiting after the fill");
  endtask

  task automatic case_queue_full();
    bit [TXN_TAG_W-1:0] tag;
    accept_release(40, tag);
    for (int f = 0; f < ACK_DEPTH; f++) begin
      clear_stage();
      st_rsp_ready = 0;
      fence(1, SCOPE_DIE, 30 + f);
      run_cycle();
      expect_true(last_accept && !last_marked, "queue full: acquire not finished at T2");
    end
    clear_stage();
    st_rsp_ready = 0;
    fence(0, SCOPE_DIE, 40);
    run_cycle();
    expect_true(!last_accept && last_wake == WAKE_FENCE, "queue full: release not refused");
    expect_true(!slot_free, "queue full: slot free with a full queue");
  endtask

  task automatic case_scrub();
    bit [EPOCH_W-1:0] epoch_start;
    epoch_start = epoch;
    clear_stage();
    st_scrub_ok = 0;
    fence(1, SCOPE_DEVICE, 7);
    run_cycle();
    expect_true(!last_accept && last_wake == WAKE_SCRUB, "scrub: device acquire not held");
    clear_stage();
    st_scrub_ok = 0;
    fence(1, SCOPE_DIE, 7);
    run_cycle();
    expect_true(last_accept, "scrub: die acquire held");
    expect_true(epoch == epoch_start, "scrub: die acquire moved the epoch");
    clear_stage();
    fence(1, SCOPE_SYSTEM, 7);
    run_cycle();
    expect_true(last_accept && epoch == epoch_start + 1'b1,
                "scrub: system acquire did not move the epoch");
  endtask

  task automatic random_phase(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      if (n % 500 == 0) begin
        merge_mode  = merge_mode_e'($urandom_range(3));
        p_fence     = $urandom_range(5, 30);
        p_alloc     = $urandom_range(10, 60);
        p_fill      = $urandom_range(10, 50);
        p_accept    = $urandom_range(0, 50);
        p_release   = $urandom_range(2, 30);
        p_done      = $urandom_range(10, 50);
        p_ready     = $urandom_range(0, 3) == 0 ? $urandom_range(5, 40) : $urandom_range(60, 100);
        p_scrub     = $urandom_range(70, 100);
        id_range    = $urandom_range(0, 1) == 1 ? 8 : REQUESTERS;
        entry_limit = $urandom_range(0, 3) == 0 ? MAX_ENTRIES : 24;
      end
      random_stage();
      run_cycle();
    end
  endtask

  // SEQUENCE
  initial begin
    int random_cycles;
    int reset_at;
    errors      = 0;
    cycle_count = 0;
    next_tag    = '0;
    acks_seen   = 0;
    merge_mode  = MODE_SCOPED;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = RANDOM_CYCLES_DEFAULT;
    clear_stage();
    apply_reset(3);

    case_same_cycle_fill();
    drain("same-cycle fill");
    apply_reset(2);
    acks_seen = 0;
    case_narrow_entries();
    drain("narrow entries");
    case_release_error();
    drain("release error");
    case_release_queued_write();
    drain("release queued write");
    case_release_error_attribution();
    drain("release error attribution");
    case_release_room();
    drain("release room");
    case_release_event_timing();
    drain("release event timing");
    case_slots_full();
    drain("slots full");
    case_queue_full();
    drain("queue full");
    case_scrub();
    drain("scrub");

    // random traffic with one reset in the middle
    reset_at = random_cycles / 2;
    random_phase(reset_at);
    apply_reset(2);
    clear_stage();
    fence(1, SCOPE_DEVICE, 1);
    st_accept_valid = 1;
    st_accept_id    = 1;
    run_cycle();
    expect_true(last_accept, "first cycle after reset: acquire not taken");
    random_phase(random_cycles - reset_at);
    drain("random");

    if (errors != 0) begin
      $fatal(1, "bzm_scope testbench FAILED with %0d errors after %0d cycles", errors, cycle_count);
    end
    $display("bzm_scope testbench PASSED after %0d cycles, %0d acknowledgments", cycle_count,
             acks_seen);
    $finish;
  end

  // watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = RANDOM_CYCLES_DEFAULT;
    repeat (limit + 40000) @(posedge clk);
    $fatal(1, "bzm_scope testbench: cycle watchdog expired");
  end

endmodule
