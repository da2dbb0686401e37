// Proof harness of the fence engine with two requesters and three MSHR entries.
module scope_fence_harness
  import bzm_pkg::*;
#(
  parameter int unsigned SMALL_REQUESTERS = 2,
  parameter int unsigned SMALL_ENTRIES    = 3,
  parameter int unsigned SMALL_WRITES     = 3  // writes outstanding per requester and colour
) (
  input logic                i_clk,
  input logic                i_wr_accept_valid,
  input logic [REQ_ID_W-1:0] i_wr_accept_id,
  input logic                i_rel_accept_valid,
  input logic [REQ_ID_W-1:0] i_rel_accept_id,
  input logic                i_wr_done_t2_valid,
  input write_done_t         i_wr_done_t2,
  input logic                i_wr_done_b_valid,
  input write_done_t         i_wr_done_b,
  input logic                i_t2_fence_valid,
  input fence_req_t          i_t2_fence,
  input logic                i_alloc_valid,
  input scope_e              i_alloc_scope,
  input logic [1:0]          i_alloc_entry,
  input logic                i_fill_valid,
  input logic [1:0]          i_fill_entry,
  input logic                i_fill_error,
  input logic                i_scrub_ok,
  input logic                i_rsp_ready
);

  localparam int unsigned ID_W = $clog2(SMALL_REQUESTERS);

  // RESET
  // Held for the first cycle only, from the initial value of the harness.
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  // DUT
  colour_t       [SMALL_REQUESTERS-1:0] colours;
  logic          [SMALL_REQUESTERS-1:0] rel_room;
  logic          [SMALL_REQUESTERS-1:0] rel_pending;
  fence_result_t                        t2_result;
  fill_done_t                           fill_done;
  fence_mark_t                          fence_close;
  fence_mark_t                          fence_mark;
  logic          [         EPOCH_W-1:0] epoch;
  logic                                 slot_free;
  logic [                          2:0] ack_free;
  logic [                          2:0] unfilled_zero;
  logic                                 rsp_valid;
  rsp_head_t                            rsp;
  logic          [           FENCE_W:0] acq_waiting;

  bzm_scope #(
    .REQUESTER_COUNT(SMALL_REQUESTERS)
  ) u_scope (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n_r),
    .i_wr_accept_valid (i_wr_accept_valid),
    .i_wr_accept_id    (i_wr_accept_id),
    .i_rel_accept_valid(i_rel_accept_valid),
    .i_rel_accept_id   (i_rel_accept_id),
    .o_colours         (colours),
    .o_rel_room        (rel_room),
    .i_wr_done_t2_valid(i_wr_done_t2_valid),
    .i_wr_done_t2      (i_wr_done_t2),
    .i_wr_done_b_valid (i_wr_done_b_valid),
    .i_wr_done_b       (i_wr_done_b),
    .i_wr_done_drop_valid(1'b0),
    .i_wr_done_drop    ('0),
    .i_t2_fence_valid  (i_t2_fence_valid),
    .i_t2_fence        (i_t2_fence),
    .o_t2_fence_result (t2_result),
    .i_alloc_valid     (i_alloc_valid),
    .i_alloc_scope     (i_alloc_scope),
    .i_fill_done_valid (i_fill_valid),
    .i_fill_done       (fill_done),
    .o_close           (fence_close),
    .o_mark            (fence_mark),
    .o_epoch           (epoch),
    .i_scrub_ok        (i_scrub_ok),
    .o_rel_pending     (rel_pending),
    .o_slot_free       (slot_free),
    .o_ack_free        (ack_free),
    .o_unfilled_zero   (unfilled_zero),
    .o_rsp_valid       (rsp_valid),
    .o_rsp             (rsp),
    .i_rsp_ready       (i_rsp_ready),
    .o_acq_waiting     (acq_waiting)
  );

  // MSHR ENTRIES
  // Marks and fills follow the MSHR file: a mark sets the slot bit of every
  // covered entry, and an entry filled in the marking cycle already carries it.
  logic                  entry_valid_r[SMALL_ENTRIES];
  scope_e                entry_scope_r[SMALL_ENTRIES];
  logic [FENCES-1:0]     entry_mask_r [SMALL_ENTRIES];
  logic [SMALL_ENTRIES-1:0] entry_covered;

  always_comb begin
    for (int e = 0; e < SMALL_ENTRIES; e++) begin
      entry_covered[e] = entry_valid_r[e] && (fence_mark.all || entry_scope_r[e] >= fence_mark.scope);
    end
  end

  always_comb begin
    fill_done.entry     = ENTRY_W'(i_fill_entry);
    fill_done.scope     = entry_scope_r[i_fill_entry];
    fill_done.error     = i_fill_error;
    fill_done.wait_mask = entry_mask_r[i_fill_entry];
    if (fence_mark.valid && entry_covered[i_fill_entry]) begin
      fill_done.wait_mask[fence_mark.slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      for (int e = 0; e < SMALL_ENTRIES; e++) begin
        entry_valid_r[e] <= 1'b0;
        entry_scope_r[e] <= SCOPE_DIE;
        entry_mask_r[e]  <= '0;
      end
    end else begin
      for (int e = 0; e < SMALL_ENTRIES; e++) begin
        if (fence_mark.valid && entry_covered[e]) begin
          entry_mask_r[e][fence_mark.slot] <= 1'b1;
        end
        if (i_fill_valid && 32'(i_fill_entry) == e) begin
          entry_valid_r[e] <= 1'b0;
          entry_mask_r[e]  <= '0;
        end
        if (i_alloc_valid && 32'(i_alloc_entry) == e) begin
          entry_valid_r[e] <= 1'b1;
          entry_scope_r[e] <= i_alloc_scope;
          entry_mask_r[e]  <= '0;
        end
      end
    end
  end

  // RELEASES AND WRITES
  // Releases accepted and not yet at T2, and writes accepted and not yet done.
  logic [REL_CNT_W-1:0] queued_r[SMALL_REQUESTERS];
  logic [          2:0] writes_r[SMALL_REQUESTERS][COLOURS];
  logic [ID_W-1:0]      rel_id;
  logic [ID_W-1:0]      fence_id;
  logic [ID_W-1:0]      write_id;
  logic [ID_W-1:0]      done_t2_id;
  logic [ID_W-1:0]      done_b_id;
  logic                 t2_release;

  assign rel_id     = ID_W'(i_rel_accept_id);
  assign fence_id   = ID_W'(i_t2_fence.id);
  assign write_id   = ID_W'(i_wr_accept_id);
  assign done_t2_id = ID_W'(i_wr_done_t2.id);
  assign done_b_id  = ID_W'(i_wr_done_b.id);
  assign t2_release = i_t2_fence_valid && i_t2_fence.op == OP_RELEASE && t2_result.accept;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      for (int r = 0; r < SMALL_REQUESTERS; r++) begin
        queued_r[r] <= '0;
        for (int c = 0; c < COLOURS; c++) begin
          writes_r[r][c] <= '0;
        end
      end
    end else begin
      for (int r = 0; r < SMALL_REQUESTERS; r++) begin
        queued_r[r] <= queued_r[r] + REL_CNT_W'(i_rel_accept_valid && 32'(rel_id) == r)
                     - REL_CNT_W'(t2_release && 32'(fence_id) == r);
        for (int c = 0; c < COLOURS; c++) begin
          writes_r[r][c] <= writes_r[r][c]
              + 3'(i_wr_accept_valid && 32'(write_id) == r && colours[r] == COLOUR_W'(c))
              - 3'(i_wr_done_t2_valid && 32'(done_t2_id) == r && i_wr_done_t2.colour == COLOUR_W'(c))
              - 3'(i_wr_done_b_valid && 32'(done_b_id) == r && i_wr_done_b.colour == COLOUR_W'(c));
        end
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (rst_n_r) begin
      // requesters in range, one port acceptance a cycle
      assume (32'(i_wr_accept_id) < SMALL_REQUESTERS);
      assume (32'(i_rel_accept_id) < SMALL_REQUESTERS);
      assume (32'(i_t2_fence.id) < SMALL_REQUESTERS);
      assume (32'(i_wr_done_t2.id) < SMALL_REQUESTERS);
      assume (32'(i_wr_done_b.id) < SMALL_REQUESTERS);
      assume (!(i_wr_accept_valid && i_rel_accept_valid));

      // a release waits at the port without room, a write beyond the model's count never comes
      assume (!i_rel_accept_valid || rel_room[rel_id]);
      assume (!i_wr_accept_valid || 32'(writes_r[write_id][colours[write_id]]) < SMALL_WRITES);

      // only writes that were accepted finish, each once
      assume (!i_wr_done_t2_valid || writes_r[done_t2_id][i_wr_done_t2.colour] != '0);
      assume (!i_wr_done_b_valid || writes_r[done_b_id][i_wr_done_b.colour] != '0);
      assume (!(i_wr_done_t2_valid && i_wr_done_b_valid && done_t2_id == done_b_id
                && i_wr_done_t2.colour == i_wr_done_b.colour
                && writes_r[done_b_id][i_wr_done_b.colour] < 3'd2));

      // T2 carries an acquire, or the oldest release its requester has not yet had taken
      assume (!i_t2_fence_valid || i_t2_fence.op == OP_ACQUIRE || i_t2_fence.op == OP_RELEASE);
      assume (!i_t2_fence_valid || i_t2_fence.scope != scope_e'(2'd3));
      assume (!i_t2_fence_valid || i_t2_fence.op != OP_RELEASE
              || (queued_r[fence_id] != '0
                  && i_t2_fence.colour == colour_t'(colours[fence_id] - COLOUR_W'(queued_r[fence_id]))));

      // one T2 result a cycle, entries allocated free and filled valid
      assume (!(i_t2_fence_valid && i_alloc_valid));
      assume (!i_alloc_valid || i_alloc_scope != scope_e'(2'd3));
      assume (32'(i_alloc_entry) < SMALL_ENTRIES && 32'(i_fill_entry) < SMALL_ENTRIES);
      assume (!i_alloc_valid || !entry_valid_r[i_alloc_entry]);
      assume (!i_fill_valid || entry_valid_r[i_fill_entry]);
    end
  end

  // INVARIANTS
  // The marks that the entries carry agree with the fence slots and the counts of
  // unfilled entries, so the acquire properties are proved by induction.
`ifdef SCOPE_CHECK_ACQUIRE
  logic [ENTRY_CNT_W-1:0] marked_count[FENCES];
  logic [ENTRY_CNT_W-1:0] scope_count[3];
  logic [FENCES-1:0]      marks_agree;
  logic [2:0]             counts_agree;
  logic                   free_unmarked;

  always_comb begin
    free_unmarked = 1'b1;
    for (int s = 0; s < FENCES; s++) begin
      marked_count[s] = '0;
    end
    for (int s = 0; s < 3; s++) begin
      scope_count[s] = '0;
    end
    for (int e = 0; e < SMALL_ENTRIES; e++) begin
      if (!entry_valid_r[e] && entry_mask_r[e] != '0) begin
        free_unmarked = 1'b0;
      end
      for (int s = 0; s < FENCES; s++) begin
        marked_count[s] = marked_count[s] + ENTRY_CNT_W'(entry_valid_r[e] && entry_mask_r[e][s]);
      end
      for (int s = 0; s < 3; s++) begin
        scope_count[s] = scope_count[s]
                       + ENTRY_CNT_W'(entry_valid_r[e] && entry_scope_r[e] >= scope_e'(s));
      end
    end
    for (int s = 0; s < FENCES; s++) begin
      if (u_scope.u_check.busy_r[s] && u_scope.u_check.acquire_r[s]
          && u_scope.u_check.slot_state[s] == 2'd1) begin
        marks_agree[s] = marked_count[s] == u_scope.u_check.owed_r[s];
      end else begin
        marks_agree[s] = marked_count[s] == '0;
      end
    end
    for (int s = 0; s < 3; s++) begin
      counts_agree[s] = scope_count[s] == u_scope.u_check.wider_r[s];
    end
  end

  always_comb begin
    if (rst_n_r) begin
      i_marks_agree : assert (marks_agree == '1);
      i_counts_agree : assert (counts_agree == '1);
      i_free_unmarked : assert (free_unmarked);
    end
  end
`endif

  // RELEASE INVARIANTS
  // The engine's write counts, release colours and releases in flight agree with the
  // harness and the reference, so the release half is proved by induction as well.
`ifdef SCOPE_CHECK_EARLY
  logic [SMALL_REQUESTERS-1:0] counts_match;
  logic [SMALL_REQUESTERS-1:0] releases_match;
  logic [FENCES-1:0]           release_slots_agree;
  logic [2:0]                  held[SMALL_REQUESTERS];
  logic                        events_in_range;
  logic                        accept_colour_ok;
  logic                        queue_ends_ok;

  always_comb begin
    for (int r = 0; r < SMALL_REQUESTERS; r++) begin
      counts_match[r] = 1'b1;
      for (int c = 0; c < COLOURS; c++) begin
        counts_match[r] &= u_scope.wcount_nxt[r][c] == u_scope.u_check.writes_r[r][c]
                        && 3'(u_scope.u_check.writes_r[r][c]) == writes_r[r][c];
      end
      held[r] = '0;
      for (int s = 0; s < FENCES; s++) begin
        held[r] = held[r] + 3'(u_scope.slot_r[s].state != 2'd0 && !u_scope.slot_r[s].acquire
                               && 32'(u_scope.slot_r[s].id) == r);
      end
      for (int k = 0; k < 4; k++) begin
        held[r] = held[r] + 3'(32'(k) < 32'(u_scope.ack_count_r)
                               && u_scope.ack_q_r[u_scope.ack_head_r+2'(k)].op == RSP_RELEASE_ACK
                               && 32'(u_scope.ack_q_r[u_scope.ack_head_r+2'(k)].id) == r);
      end
      releases_match[r] = held[r] == 3'(u_scope.rel_pending_r[r])
                       && u_scope.rel_out_r[r] == queued_r[r] + REL_CNT_W'(u_scope.rel_pending_r[r])
                       && 32'(queued_r[r]) + 32'(u_scope.rel_pending_r[r]) < COLOURS;
    end
    for (int s = 0; s < FENCES; s++) begin
      release_slots_agree[s] = 1'b1;
      if (u_scope.slot_r[s].state != 2'd0 && !u_scope.slot_r[s].acquire) begin
        release_slots_agree[s] = 32'(u_scope.slot_r[s].id) < SMALL_REQUESTERS
            && u_scope.u_check.counted_r[s]
            && 32'(u_scope.u_check.id_r[s]) == 32'(u_scope.slot_r[s].id)
            && u_scope.u_check.colour_r[s] == u_scope.slot_r[s].colour
            && u_scope.slot_r[s].colour == colour_t'(u_scope.colour_r[u_scope.slot_r[s].id]
                                                     - COLOUR_W'(queued_r[u_scope.slot_r[s].id])
                                                     - 1'b1)
            && (u_scope.slot_r[s].state != 2'd2
                || u_scope.u_check.writes_r[u_scope.slot_r[s].id][u_scope.slot_r[s].colour] == '0);
      end
    end
    // The registered write events are kept in equal copies.
    events_in_range  = 1'b1;
    accept_colour_ok = 1'b1;
    for (int k = 0; k < u_scope.EVENT_COPIES; k++) begin
      events_in_range = events_in_range
          && (!u_scope.accept_r[k].valid || 32'(u_scope.accept_r[k].id) < SMALL_REQUESTERS)
          && (!u_scope.done_t2_r[k].valid || 32'(u_scope.done_t2_r[k].id) < SMALL_REQUESTERS)
          && (!u_scope.done_b_r[k].valid || 32'(u_scope.done_b_r[k].id) < SMALL_REQUESTERS)
          && !u_scope.done_drop_r[k].valid
          && u_scope.accept_r[k] == u_scope.accept_r[0] && u_scope.done_t2_r[k] == u_scope.done_t2_r[0]
          && u_scope.done_b_r[k] == u_scope.done_b_r[0];
      accept_colour_ok = accept_colour_ok && (!u_scope.accept_r[k].valid
          || u_scope.accept_r[k].colour == u_scope.colour_r[u_scope.accept_r[k].id]);
    end
    queue_ends_ok = u_scope.ack_tail_r == u_scope.ack_head_r + 2'(u_scope.ack_count_r)
                 && u_scope.ack_count_r <= 3'd4;
  end

  always_comb begin
    if (rst_n_r) begin
      i_counts_match : assert (counts_match == '1);
      i_releases_match : assert (releases_match == '1);
      i_release_slots_agree : assert (release_slots_agree == '1);
      i_events_in_range : assert (events_in_range);
      i_accept_colour : assert (accept_colour_ok);
      i_queue_ends : assert (queue_ends_ok);
    end
  end
`endif

  // ANSWER BOUND INVARIANTS
  // A done slot s waits for the slots ahead of it in the rotation from rr_ptr_r,
  // each of which can be followed by one T2 acknowledgment. The ready cycles it
  // has waited plus two for every slot ahead, and one while the queue may go first,
  // stay within 2 x FENCES. A held offer is counted as the send it will make.
`ifdef SCOPE_CHECK_LATE
  localparam int unsigned SLOT_LIMIT = 2 * FENCES;

  logic [FENCES-1:0] slot_waits_ok;
  logic              head_wait_ok;

  always_comb begin
    for (int s = 0; s < FENCES; s++) begin
      int unsigned wait_cycles;
      int unsigned ahead;
      int unsigned ahead_of_lock;
      wait_cycles   = 32'(u_scope.u_check.wait_r[s]);
      ahead         = 32'(FENCE_W'(FENCE_W'(s) - u_scope.rr_ptr_r));
      ahead_of_lock = 32'(FENCE_W'(FENCE_W'(s) - u_scope.lock_slot_r - 1'b1));
      if (!u_scope.u_check.complete[s] || u_scope.slot_r[s].state != 2'd2) begin
        slot_waits_ok[s] = wait_cycles == 0;
      end else if (!u_scope.lock_r) begin
        slot_waits_ok[s] = wait_cycles + 2 * ahead + 32'(!u_scope.prefer_slot_r) <= SLOT_LIMIT;
      end else if (u_scope.lock_queue_r) begin
        slot_waits_ok[s] = wait_cycles + 2 * ahead + 1 <= SLOT_LIMIT;
      end else if (u_scope.lock_slot_r != FENCE_W'(s)) begin
        slot_waits_ok[s] = wait_cycles + 2 * ahead_of_lock + 2 <= SLOT_LIMIT;
      end else begin
        slot_waits_ok[s] = wait_cycles <= SLOT_LIMIT;
      end
    end
    head_wait_ok = u_scope.u_check.head_wait_r <= 1
        && (u_scope.u_check.head_wait_r == '0
            || (u_scope.lock_r ? u_scope.lock_queue_r : !u_scope.prefer_slot_r));
  end

  always_comb begin
    if (rst_n_r) begin
      i_slot_waits : assert (slot_waits_ok == '1);
      i_head_wait : assert (head_wait_ok);
    end
  end
`endif

  // REACHABILITY
  // Acknowledgments that waited for a fill or a write, so the bounded runs are
  // known to reach them.
  logic marked_r;
  logic waiting_release_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      marked_r          <= 1'b0;
      waiting_release_r <= 1'b0;
    end else begin
      marked_r <= marked_r || fence_mark.valid;
      if (t2_release && writes_r[fence_id][i_t2_fence.colour] != '0) begin
        waiting_release_r <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n_r) begin
      c_acquire_waited : cover (marked_r && rsp_valid && i_rsp_ready && rsp.op == RSP_ACQUIRE_ACK
                                && acq_waiting == '0);
      c_release_waited : cover (waiting_release_r && rsp_valid && i_rsp_ready
                                && rsp.op == RSP_RELEASE_ACK);
      c_slots_full : cover (!u_scope.any_free && u_scope.ack_count_r == 3'd4);
      c_slot_longest_wait : cover (32'(u_scope.u_check.wait_r[0]) == 2 * FENCES);
    end
  end

endmodule
