// Proof harness of the MSHR file under the commands that the T2 decision may give.
module mshr_file_harness
  import bzm_pkg::*;
(
  input logic         i_clk,
  input lookup_t      i_lookup,
  input logic         i_alloc_valid,
  input mshr_alloc_t  i_alloc,
  input logic         i_merge_valid,
  input mshr_merge_t  i_merge,
  input fence_mark_t  i_close,
  input logic         i_mark_valid,
  input logic         i_ar_ready,
  input logic         i_fill_valid,
  input fill_beat_t   i_fill,
  input logic         i_fill_ready,
  input logic         i_walk_ready,
  input logic         i_watch  // the target added in this cycle is the watched one
);

  // RESET
  // Held for the first cycle only, from the initial value of the harness.
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  // T2 OCCUPANT
  logic              t2_valid_r;
  logic [LINE_W-1:0] t2_line_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      t2_valid_r <= 1'b0;
      t2_line_r  <= '0;
    end else begin
      t2_valid_r <= i_lookup.valid;
      t2_line_r  <= i_lookup.line;
    end
  end

  // COMMANDS
  // Targets carry no requester id. The tag bit marks the watched target, which at
  // most one command of the run adds.
  logic        watched_r;
  logic        watch_take;
  mshr_alloc_t alloc;
  mshr_merge_t merge;
  fence_mark_t mark;

  assign watch_take = i_watch && !watched_r && (i_alloc_valid || i_merge_valid);

  always_comb begin
    alloc            = i_alloc;
    alloc.line       = t2_line_r;
    alloc.target.id  = '0;
    alloc.target.tag = watch_take;
    merge            = i_merge;
    merge.target.id  = '0;
    merge.target.tag = watch_take;
    mark             = i_close;
    mark.valid       = i_close.valid && i_mark_valid;
  end

  // DUT
  mshr_lookup_t                    t2;
  logic         [ ENTRY_CNT_W-1:0] free_count;
  logic         [     ENTRY_W-1:0] free_entry;
  logic         [TARGET_CNT_W-1:0] target_free_count;
  logic                            ar_valid;
  ar_req_t                         ar;
  fill_info_t                      fill_info;
  logic                            tag_fill_valid;
  tag_fill_t                       tag_fill;
  logic                            fill_done_valid;
  fill_done_t                      fill_done;
  logic                            walk_valid;
  walk_t                           walk;
  logic                            freed_valid;
  logic         [     ENTRY_W-1:0] freed;

  bzm_mshr u_mshr (
    .i_clk              (i_clk),
    .i_rst_n            (rst_n_r),
    .i_lookup           (i_lookup),
    .o_t2               (t2),
    .o_free_count       (free_count),
    .o_free_entry       (free_entry),
    .o_target_free_count(target_free_count),
    .i_alloc_valid      (i_alloc_valid),
    .i_alloc            (alloc),
    .i_merge_valid      (i_merge_valid),
    .i_merge            (merge),
    .i_close            (i_close),
    .i_mark             (mark),
    .o_ar_valid         (ar_valid),
    .o_ar               (ar),
    .i_ar_ready         (i_ar_ready),
    .i_fill_valid       (i_fill_valid),
    .i_fill             (i_fill),
    .i_fill_ready       (i_fill_ready),
    .o_fill_info        (fill_info),
    .o_tag_fill_valid   (tag_fill_valid),
    .o_tag_fill         (tag_fill),
    .o_fill_done_valid  (fill_done_valid),
    .o_fill_done        (fill_done),
    .o_walk_valid       (walk_valid),
    .o_walk             (walk),
    .i_walk_ready       (i_walk_ready),
    .o_freed_valid      (freed_valid),
    .o_freed            (freed)
  );

  // READS IN FLIGHT
  // An entry between its AR handshake and its last beat, as the AXI master sees it.
  logic [ENTRIES-1:0] flight_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      flight_r <= '0;
    end else begin
      if (ar_valid && i_ar_ready) begin
        flight_r[ar.entry] <= 1'b1;
      end
      if (i_fill_valid && i_fill_ready && i_fill.last) begin
        flight_r[i_fill.entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      watched_r <= 1'b0;
    end else if (watch_take) begin
      watched_r <= 1'b1;
    end
  end

  // ENVIRONMENT
  // Each assumption is a rule of the T2 decision or the AXI master, and the
  // decision's own assertions check it in the slice.
  always_comb begin
    if (rst_n_r) begin
      // one T2 command a cycle, for the request that was looked up a cycle earlier
      assume (32'(i_alloc_valid) + 32'(i_merge_valid) + 32'(i_close.valid) <= 1);
      assume (!(i_alloc_valid || i_merge_valid) || t2_valid_r);

      // an allocation needs a free entry and a free slot, and takes a known scope
      assume (!i_alloc_valid || (free_count != '0 && target_free_count != '0));
      assume (!i_alloc_valid || i_alloc.scope != scope_e'(2'd3));
      assume (!i_close.valid || i_close.scope != scope_e'(2'd3));

      // a way allocation supersedes the line's writer, at any point of its fill;
      // its write-target sectors are free, so any supersede may hand over
      assume (!i_alloc_valid || i_alloc.supersede == (i_alloc.allocating && t2.writer_valid));

      // a merge goes to the CAM's candidate, adds sectors only before issue of a
      // no-allocate entry, and needs a free slot
      assume (!i_merge_valid || (t2.merge_valid && i_merge.entry == t2.merge_entry));
      assume (!i_merge_valid || target_free_count != '0);
      assume (!i_merge_valid || i_merge.add_fetch == '0 || (!t2.merge_allocating
                                                              && !t2.merge_issued));

      // fill beats only for reads in flight
      assume (!i_fill_valid || flight_r[i_fill.entry]);
    end
  end

  // REACHABILITY
  // Every target slot in use with the watched target among them and then answered,
  // two open entries of one line at different scopes, and a supersede.
  logic full_r;
  logic answered;
  logic open_pair;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      full_r <= 1'b0;
    end else if (watched_r && target_free_count == '0) begin
      full_r <= 1'b1;
    end
  end

  assign answered = walk_valid && i_walk_ready && walk.target.tag[0];

  always_comb begin
    open_pair = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (u_mshr.u_file_check.open[i] && u_mshr.u_file_check.open[j]
            && u_mshr.line_r[i] == u_mshr.line_r[j] && u_mshr.scope_r[i] != u_mshr.scope_r[j]) begin
          open_pair = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n_r) begin
      c_full_then_answered : cover (full_r && answered);
      c_open_pair : cover (open_pair);
      c_supersede : cover (i_alloc_valid && i_alloc.supersede);
    end
  end

  // INVARIANTS
  // The free entry, the CAM's registered line match, the read-issue and walk
  // queues, the reads in flight, the held and parked entries, the parked pick and
  // the line's writer agree with the entries, so the properties are proved by
  // induction.
`ifdef MSHR_INDUCTION
  localparam int unsigned INDEX_W = $clog2(ENTRIES);

  logic [ENTRIES-1:0] lowest_free;
  logic [ENTRIES-1:0] match_agrees;
  logic               free_agrees;
  logic [ENTRIES-1:0] ar_queued;  // entries in the read-issue queue
  logic [ENTRIES-1:0] walk_queued;
  logic               ar_queue_once;
  logic               walk_queue_once;
  logic [ENTRIES-1:0] entries_agree;
  logic [ENTRY_W:0]   ar_count;
  logic [ENTRY_W:0]   walk_count;
  logic [ENTRIES-1:0] holds_agree;
  logic               pick_agrees;
  logic [ENTRIES-1:0] writers;  // unfilled allocating entries not superseded
  logic               writer_once;
  logic               writer_agrees;

  function automatic logic [ENTRY_W:0] queue_count(input logic [INDEX_W-1:0] head,
                                                   input logic head_lap,
                                                   input logic [INDEX_W-1:0] tail,
                                                   input logic tail_lap);
    if (head_lap == tail_lap) begin
      return (ENTRY_W + 1)'(tail) - (ENTRY_W + 1)'(head);
    end
    return (ENTRY_W + 1)'(ENTRIES) - (ENTRY_W + 1)'(head) + (ENTRY_W + 1)'(tail);
  endfunction

  assign ar_count   = queue_count(u_mshr.u_ar_queue.head_r, u_mshr.u_ar_queue.head_lap_r,
                                  u_mshr.u_ar_queue.tail_r, u_mshr.u_ar_queue.tail_lap_r);
  assign walk_count = queue_count(u_mshr.u_walk_queue.head_r, u_mshr.u_walk_queue.head_lap_r,
                                  u_mshr.u_walk_queue.tail_r, u_mshr.u_walk_queue.tail_lap_r);

  always_comb begin
    lowest_free = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (!u_mshr.valid_r[i]) begin
        lowest_free = ENTRIES'(1) << i;
      end
    end
    free_agrees = u_mshr.free_onehot_r == lowest_free
               && (lowest_free == '0 || lowest_free == ENTRIES'(1) << u_mshr.free_entry_r)
               && 32'(u_mshr.free_count_r) == ENTRIES - $countones(u_mshr.valid_r);

    ar_queued       = '0;
    walk_queued     = '0;
    ar_queue_once   = 1'b1;
    walk_queue_once = 1'b1;
    for (int p = 0; p < ENTRIES; p++) begin
      logic [ENTRY_W-1:0] ar_entry;
      logic [ENTRY_W-1:0] walk_entry;
      ar_entry   = u_mshr.u_ar_queue.slot_r[INDEX_W'(u_mshr.u_ar_queue.head_r + INDEX_W'(p))];
      walk_entry = u_mshr.u_walk_queue.slot_r[INDEX_W'(u_mshr.u_walk_queue.head_r + INDEX_W'(p))];
      if (p < 32'(ar_count)) begin
        ar_queue_once = ar_queue_once && !ar_queued[ar_entry];
        ar_queued[ar_entry] = 1'b1;
      end
      if (p < 32'(walk_count)) begin
        walk_queue_once = walk_queue_once && !walk_queued[walk_entry];
        walk_queued[walk_entry] = 1'b1;
      end
    end

    for (int i = 0; i < ENTRIES; i++) begin
      logic               presented;
      logic               walking;
      logic [ENTRY_W-1:0] successor;
      presented = u_mshr.ar_valid_r && u_mshr.ar_entry_r == ENTRY_W'(i);
      walking   = u_mshr.walk_valid_r && u_mshr.walk_entry_r == ENTRY_W'(i);
      match_agrees[i] = !u_mshr.valid_r[i] || u_mshr.u_cam.line_match_r[i]
                        == (u_mshr.u_cam.t2_valid_r && u_mshr.line_r[i] == u_mshr.u_cam.t2_line_r);
      entries_agree[i] = (!ar_queued[i] || (u_mshr.valid_r[i] && !u_mshr.issued_r[i] && !presented))
                      && (!presented || (u_mshr.valid_r[i] && !u_mshr.issued_r[i]))
                      && flight_r[i] == (u_mshr.valid_r[i] && u_mshr.issued_r[i] && !u_mshr.filled_r[i])
                      && (!u_mshr.filled_r[i] || u_mshr.issued_r[i])
                      && (!walk_queued[i] || (u_mshr.valid_r[i] && u_mshr.filled_r[i] && !walking))
                      && (!walking || (u_mshr.valid_r[i] && u_mshr.filled_r[i]));

      // held: superseded, waits for a valid, unfilled, unheld successor and is not queued;
      // parked: filled while held, not yet pushed; a filled held entry is parked
      successor = u_mshr.successor_now[i];
      holds_agree[i] = (!u_mshr.held_r[i] || (u_mshr.valid_r[i] && u_mshr.superseded_r[i]
                                              && successor != ENTRY_W'(i)
                                              && u_mshr.valid_r[successor]
                                              && !u_mshr.filled_r[successor]
                                              && !u_mshr.held_r[successor]
                                              && !walk_queued[i] && !walking))
                    && (!u_mshr.parked_r[i] || (u_mshr.valid_r[i] && u_mshr.filled_r[i]
                                                && u_mshr.superseded_r[i]
                                                && !walk_queued[i] && !walking))
                    && (!(u_mshr.valid_r[i] && u_mshr.filled_r[i] && u_mshr.held_r[i])
                        || u_mshr.parked_r[i]);
    end

    // writer: at most one a line, and the one that T2 shows for its line
    writers     = u_mshr.valid_r & u_mshr.allocating_r & ~u_mshr.filled_r & ~u_mshr.superseded_r;
    writer_once = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (writers[i] && writers[j] && u_mshr.line_r[i] == u_mshr.line_r[j]) begin
          writer_once = 1'b0;
        end
      end
    end
    writer_agrees = !t2_valid_r
                 || (u_mshr.u_cam.t2_r.writer_valid == ((u_mshr.writer_now & writers) != '0)
                     && (!u_mshr.u_cam.t2_r.writer_valid
                         || (u_mshr.writer_now[u_mshr.u_cam.t2_r.writer_entry]
                             && writers[u_mshr.u_cam.t2_r.writer_entry])));

    // pick: one hot, a parked and released entry, with that entry's error
    pick_agrees = u_mshr.pick_onehot_r == (u_mshr.pick_valid_r ? ENTRIES'(1) << u_mshr.pick_entry_r
                                                                : ENTRIES'(0))
               && (!u_mshr.pick_valid_r
                   || (u_mshr.parked_r[u_mshr.pick_entry_r] && !u_mshr.held_r[u_mshr.pick_entry_r]
                       && u_mshr.pick_error_r == (u_mshr.error_r[u_mshr.pick_entry_r]
                                                  || u_mshr.chain_error_r[u_mshr.pick_entry_r])));
  end

  always_comb begin
    if (rst_n_r) begin
      i_free_agrees : assert (free_agrees);
      i_match_agrees : assert (match_agrees == '1);
      i_t2_agrees : assert (u_mshr.u_cam.t2_valid_r == t2_valid_r
                            && u_mshr.u_cam.t2_line_r == t2_line_r);
      i_queues_once : assert (ar_queue_once && walk_queue_once);
      i_entries_agree : assert (entries_agree == '1);
      i_holds_agree : assert (holds_agree == '1 && pick_agrees);
      i_writer_agrees : assert (writer_once && writer_agrees);
    end
  end
`endif

  // LIST INVARIANTS
  // Each valid entry's targets form a chain from its head, or from the slot the walk
  // shows, to its tail. The chains and the free slots share no slot and together
  // hold every slot, and the watched target sits once in its entry's chain.
`ifdef MSHR_WALK_INDUCTION
  localparam int unsigned SLOT_BITS = $bits(target_t) + TARGET_W;

  typedef struct packed {
    target_t             target;
    logic [TARGET_W-1:0] next;
  } record_t;

  record_t               table_now[TARGETS];
  logic [TARGETS-1:0]    chain[ENTRIES];
  logic [ENTRIES-1:0]    chain_ends;
  logic [TARGETS-1:0]    free_slots;
  logic                  free_once;
  logic [TARGET_CNT_W:0] free_total;
  logic                  slots_agree;
  logic                  tags_agree;
  logic                  walk_agrees;
  logic [TARGET_CNT_W-1:0] window;
  record_t               walk_record;
  logic                  walking_now;
  logic [2:0]            tag_count[ENTRIES];

  always_comb begin
    for (int t = 0; t < TARGETS; t++) begin
      table_now[t] = record_t'(u_mshr.u_table.g_flops.mem_r[t]);
      if (u_mshr.merge_valid_r && u_mshr.tail_r[u_mshr.merge_r.entry] == TARGET_W'(t)) begin
        table_now[t].target = u_mshr.tail_target_r[u_mshr.merge_r.entry];
        table_now[t].next   = u_mshr.merge_slot_r;
      end
    end
    walk_record = record_t'(u_mshr.table_rslot);
    walk_agrees = !u_mshr.walk_valid_r || u_mshr.walk_last || walk_record == table_now[u_mshr.walk_slot_r];

    tags_agree = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      logic [TARGET_W-1:0] slot;
      logic                done;
      walking_now = u_mshr.walk_valid_r && u_mshr.walk_entry_r == ENTRY_W'(e);
      slot        = walking_now ? u_mshr.walk_slot_r : u_mshr.head_r[e];
      done        = 1'b0;
      chain[e]    = '0;
      tag_count[e]   = '0;
      for (int k = 0; k < TARGETS; k++) begin
        if (!done) begin
          if (u_mshr.valid_r[e] && chain[e][slot]) begin
            tags_agree = 1'b0;
          end
          chain[e][slot] = 1'b1;
          if (slot == u_mshr.tail_now[e]) begin
            done = 1'b1;
            tag_count[e] = tag_count[e] + 3'(u_mshr.tail_target_now[e].tag[0]);
            if (u_mshr.valid_r[e] && u_mshr.tail_target_now[e].tag[0]
                != (u_mshr.u_file_check.added_r && !u_mshr.u_file_check.left_r
                    && u_mshr.u_file_check.entry_r == ENTRY_W'(e)
                    && u_mshr.tail_target_now[e] == u_mshr.u_file_check.target_r
                    && (u_mshr.u_file_check.target_r.tag[0]))) begin
              tags_agree = 1'b0;
            end
          end else begin
            if (u_mshr.valid_r[e] && table_now[slot].target.tag[0]
                && !(u_mshr.u_file_check.added_r && !u_mshr.u_file_check.left_r
                     && u_mshr.u_file_check.entry_r == ENTRY_W'(e)
                     && table_now[slot].target == u_mshr.u_file_check.target_r)) begin
              tags_agree = 1'b0;
            end
            tag_count[e] = tag_count[e] + 3'(table_now[slot].target.tag[0]);
            slot = table_now[slot].next;
          end
        end
      end
      chain_ends[e] = !u_mshr.valid_r[e] || done;
      if (u_mshr.valid_r[e] && u_mshr.u_file_check.added_r && !u_mshr.u_file_check.left_r
          && u_mshr.u_file_check.entry_r == ENTRY_W'(e) && tag_count[e] != 3'd1) begin
        tags_agree = 1'b0;
      end
      if (!u_mshr.valid_r[e]) begin
        chain[e] = '0;
      end
    end

    // free slots: staged, arriving from the store, waiting in the store, never used
    free_slots = '0;
    free_once  = 1'b1;
    free_total = '0;
    for (int k = 0; k < 2; k++) begin
      if (u_mshr.u_slots.staged_valid_r[k]) begin
        free_once = free_once && !free_slots[u_mshr.u_slots.staged_r[k]];
        free_slots[u_mshr.u_slots.staged_r[k]] = 1'b1;
        free_total = free_total + 1'b1;
      end
    end
    if (u_mshr.u_slots.arriving_r) begin
      free_once = free_once && !free_slots[u_mshr.u_slots.u_store.g_flops.rdata_r];
      free_slots[u_mshr.u_slots.u_store.g_flops.rdata_r] = 1'b1;
      free_total = free_total + 1'b1;
    end
    window = u_mshr.u_slots.write_ptr_r - u_mshr.u_slots.read_ptr_r;
    for (int p = 0; p < TARGETS; p++) begin
      logic [TARGET_W-1:0] stored;
      stored = u_mshr.u_slots.u_store.g_flops.mem_r[TARGET_W'(u_mshr.u_slots.read_ptr_r) + TARGET_W'(p)];
      if (p < 32'(window)) begin
        free_once = free_once && !free_slots[stored];
        free_slots[stored] = 1'b1;
        free_total = free_total + 1'b1;
      end
    end
    for (int t = 0; t < TARGETS; t++) begin
      if (32'(u_mshr.u_slots.fresh_r) <= t) begin
        free_once = free_once && !free_slots[t];
        free_slots[t] = 1'b1;
        free_total = free_total + 1'b1;
      end
    end

    slots_agree = free_once && 32'(u_mshr.u_slots.fresh_r) <= TARGETS && 32'(window) <= TARGETS
               && (TARGET_CNT_W + 1)'(u_mshr.u_slots.free_count_r) == free_total
               && u_mshr.u_slots.count_less_r == u_mshr.u_slots.free_count_r - 1'b1
               && u_mshr.u_slots.count_more_r == u_mshr.u_slots.free_count_r + 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      slots_agree = slots_agree && (chain[e] & free_slots) == '0;
      for (int f = e + 1; f < ENTRIES; f++) begin
        slots_agree = slots_agree && (chain[e] & chain[f]) == '0;
      end
    end
  end

  logic [TARGETS-1:0] used;
  always_comb begin
    used = free_slots;
    for (int e = 0; e < ENTRIES; e++) begin
      used = used | chain[e];
    end
  end

  always_comb begin
    if (rst_n_r) begin
      i_chains_end : assert (chain_ends == '1);
      i_slots_agree : assert (slots_agree && used == '1);
      i_tags_agree : assert (tags_agree);
      i_walk_agrees : assert (walk_agrees);
      i_walk_tail : assert (!u_mshr.walk_valid_r
                            || u_mshr.walk_tail_r == u_mshr.tail_r[u_mshr.walk_entry_r]);
      i_watch_agrees : assert (watched_r == u_mshr.u_file_check.added_r
                               && (!u_mshr.u_file_check.left_r || u_mshr.u_file_check.added_r));
      i_watched_valid : assert (!u_mshr.u_file_check.added_r || u_mshr.u_file_check.left_r
                                || u_mshr.valid_r[u_mshr.u_file_check.entry_r]);
    end
  end
`endif

endmodule
