// MSHR file: entries, address CAM, target lists and the completion walk.
module bzm_mshr
  import bzm_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  lookup_t                         i_lookup,
    output mshr_lookup_t                    o_t2,
    output logic         [ ENTRY_CNT_W-1:0] o_free_count,
    output logic         [     ENTRY_W-1:0] o_free_entry,
    output logic         [TARGET_CNT_W-1:0] o_target_free_count,
    input  logic                            i_alloc_valid,
    input  mshr_alloc_t                     i_alloc,
    input  logic                            i_merge_valid,
    input  mshr_merge_t                     i_merge,
    input  fence_mark_t                     i_close,
    input  fence_mark_t                     i_mark,
    output logic                            o_ar_valid,
    output ar_req_t                         o_ar,
    input  logic                            i_ar_ready,
    input  logic                            i_fill_valid,
    input  fill_beat_t                      i_fill,
    input  logic                            i_fill_ready,
    output fill_info_t                      o_fill_info,
    output logic                            o_tag_fill_valid,
    output tag_fill_t                       o_tag_fill,
    output logic                            o_fill_done_valid,
    output fill_done_t                      o_fill_done,
    output logic                            o_walk_valid,
    output walk_t                           o_walk,
    input  logic                            i_walk_ready,
    output logic                            o_freed_valid,
    output logic         [     ENTRY_W-1:0] o_freed
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned TARGET_BITS = $bits(target_t);
  localparam int unsigned SLOT_W = TARGET_BITS + TARGET_W;  // a target and its next pointer

  typedef struct packed {
    target_t             target;
    logic [TARGET_W-1:0] next;
  } slot_t;

  // PRIORITY HELPERS
  function automatic logic [ENTRIES-1:0] lowest_one(input logic [ENTRIES-1:0] vec);
    logic [ENTRIES-1:0] below;
    below = vec << 1;
    for (int step = 1; step < ENTRIES; step = step * 2) begin
      below = below | (below << step);
    end
    return vec & ~below;
  endfunction

  function automatic logic [ENTRY_W-1:0] onehot_index(input logic [ENTRIES-1:0] onehot);
    logic [ENTRY_W-1:0] index;
    index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      index = index | (onehot[i] ? ENTRY_W'(i) : '0);
    end
    return index;
  endfunction

  function automatic logic [SECTORS-1:0] half_sectors(input logic [HALVES-1:0] halves);
    return {{2{halves[1]}}, {2{halves[0]}}};
  endfunction

  // ENTRY STATE
  logic [ENTRIES-1:0] valid_r;
  logic [ENTRIES-1:0][LINE_W-1:0] line_r;
  logic [ENTRIES-1:0] allocating_r;
  logic [ENTRIES-1:0][WAY_W-1:0] way_r;
  scope_e [ENTRIES-1:0] scope_r;
  logic [EPOCH_W-1:0] epoch_r[ENTRIES];
  logic [ENTRIES-1:0] closed_r;
  logic [ENTRIES-1:0] superseded_r;
  logic [ENTRIES-1:0] quiet_r;  // the head target gets no answer
  logic [ENTRIES-1:0][SECTORS-1:0] fetch_r;
  logic [ENTRIES-1:0][SECTORS-1:0] copied_r;
  logic [ENTRIES-1:0][SECTORS-1:0] wt_r;
  logic [ENTRIES-1:0][HALVES-1:0] read_halves_r;  // halves with a read target
  logic [ENTRIES-1:0] issued_r;
  logic [ENTRIES-1:0] filled_r;
  logic [ENTRIES-1:0] started_r;  // a fill beat has arrived
  logic [ENTRIES-1:0] error_r;
  logic [ENTRIES-1:0] held_r;  // handed its write targets over, waits for the successor
  logic [ENTRIES-1:0] parked_r;  // filled while held, not yet in the walk queue
  logic [ENTRIES-1:0] chain_error_r;  // error of the successor chain
  logic [ENTRY_W-1:0] successor_r[ENTRIES];  // a redirect lands one cycle late
  logic [FENCES-1:0] wait_r[ENTRIES];
  logic [TARGET_W-1:0] head_r[ENTRIES];
  logic [TARGET_W-1:0] tail_r[ENTRIES];
  target_t tail_target_r[ENTRIES];  // written on the next append
  logic [ENTRY_CNT_W-1:0] free_count_r;

  // TARGET SLOTS
  logic slot_take;
  logic [TARGET_W-1:0] slot_new;
  logic slot_give;
  logic [TARGET_W-1:0] slot_given;

  assign slot_take = i_alloc_valid || i_merge_valid;

  bzm_mshr_slots u_slots (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_take      (slot_take),
      .o_slot      (slot_new),
      .o_free_count(o_target_free_count),
      .i_give      (slot_give),
      .i_give_slot (slot_given)
  );

  // EVENTS PER ENTRY
  logic [ENTRIES-1:0] line_now;
  logic [ENTRIES-1:0] writer_now;
  logic [ENTRIES-1:0] close_hit;
  logic [ENTRIES-1:0] supersede_hit;
  logic [ENTRIES-1:0] hold_hit;
  logic [ENTRIES-1:0] redirect_match;
  logic [ENTRIES-1:0] redirect_hit;
  logic [ENTRIES-1:0] release_hit;
  logic [ENTRIES-1:0] mark_hit;
  logic [ENTRIES-1:0] issue_hit;
  logic [ENTRIES-1:0] beat_hit;
  logic [ENTRIES-1:0] last_hit;
  logic [ENTRIES-1:0] free_hit;
  logic               handover;
  logic [ENTRY_W-1:0] writer_entry;
  logic               push_candidate;
  logic               push_valid;
  logic [ENTRY_W-1:0] push_entry;
  logic               push_error;
  logic [ENTRIES-1:0] resume_ready;
  logic [ENTRIES-1:0] resume_onehot;
  logic               resume_fire;
  logic               pick_take;
  logic [ENTRIES-1:0] pick_nxt;
  logic               pick_valid_r;
  logic [ENTRIES-1:0] pick_onehot_r;
  logic [ENTRY_W-1:0] pick_entry_r;
  logic               pick_error_r;
  logic               fill_writer;
  logic               ar_fire;
  logic               ar_valid_r;
  logic [ENTRY_W-1:0] ar_entry_r;
  logic               beat_fire;
  logic               last_fire;
  logic               walk_fire;
  logic               walk_last;
  logic [ENTRY_W-1:0] walk_entry_r;
  logic [ FENCES-1:0] mark_bit;
  logic [ENTRIES-1:0] t2_line_match;
  logic [ENTRIES-1:0] free_onehot_r;
  logic [ENTRY_W-1:0] free_entry_r;

  // SUCCESSOR
  // A redirect is written into successor_r one cycle late, to keep the handover of the
  // T2 allocation off the successor bits. Every reader takes successor_now, which
  // applies the redirect of the cycle before.
  logic               handover_r;
  logic [ENTRY_W-1:0] heir_r;
  logic [ENTRIES-1:0] redirect_match_r;
  logic [ENTRY_W-1:0] successor_now    [ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handover_r       <= 1'b0;
      heir_r           <= '0;
      redirect_match_r <= '0;
    end else begin
      handover_r       <= handover;
      heir_r           <= free_entry_r;
      redirect_match_r <= redirect_match;
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      successor_now[i] = handover_r && redirect_match_r[i] ? heir_r : successor_r[i];
    end
  end

  assign line_now  = t2_line_match & valid_r;
  assign writer_now = line_now & allocating_r & ~filled_r;
  assign ar_fire   = ar_valid_r && i_ar_ready;
  assign beat_fire = i_fill_valid && i_fill_ready;
  assign last_fire = beat_fire && i_fill.last;
  assign mark_bit  = FENCES'(1) << i_mark.slot;
  assign handover  = i_alloc_valid && i_alloc.supersede && i_alloc.wt_sectors != '0;
  assign writer_entry = onehot_index(writer_now & ~superseded_r);

  // The allocation's line is the T2 request's line, so the registered match serves for
  // closing and superseding.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      close_hit[i]     = (i_close.valid && valid_r[i]
                          && (i_close.all || scope_r[i] >= i_close.scope))
                       || (i_alloc_valid && line_now[i] && scope_r[i] == i_alloc.scope);
      supersede_hit[i] = i_alloc_valid && i_alloc.supersede && writer_now[i];
      hold_hit[i]      = handover && writer_now[i] && !superseded_r[i];
      redirect_match[i] = held_r[i] && successor_now[i] == writer_entry;
      redirect_hit[i]  = handover && redirect_match[i];
      mark_hit[i]      = i_mark.valid && valid_r[i] && !filled_r[i]
                       && (i_mark.all || scope_r[i] >= i_mark.scope);
      issue_hit[i] = ar_fire && ar_entry_r == ENTRY_W'(i);
      beat_hit[i] = beat_fire && i_fill.entry == ENTRY_W'(i);
      last_hit[i] = last_fire && i_fill.entry == ENTRY_W'(i);
      free_hit[i] = walk_fire && walk_last && walk_entry_r == ENTRY_W'(i);
    end
  end

  // MERGE APPLY
  // A merge, decided late in T2, is registered and written into its entry and the
  // target table one cycle later. Readers take the entry through the views below,
  // which include the registered merge, so they see it from the next cycle on.
  // merge_r is kept apart from the equal registers of the T2 request in other units,
  // which would otherwise carry its 128 entry loads into the admission grant.
  logic                                    merge_valid_r;
  (* keep *) mshr_merge_t                  merge_r;
  logic        [TARGET_W-1:0]              merge_slot_r;
  logic        [ ENTRIES-1:0]              merge_pend;
  logic        [ ENTRIES-1:0][SECTORS-1:0] fetch_now;
  logic        [ ENTRIES-1:0][SECTORS-1:0] wt_now;
  logic        [ ENTRIES-1:0][ HALVES-1:0] read_halves_now;
  logic        [TARGET_W-1:0]              tail_now        [ENTRIES];
  target_t                                 tail_target_now [ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_valid_r <= 1'b0;
      merge_r       <= '0;
      merge_slot_r  <= '0;
    end else begin
      merge_valid_r <= i_merge_valid;
      merge_r       <= i_merge;
      merge_slot_r  <= slot_new;
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      merge_pend[i]      = merge_valid_r && merge_r.entry == ENTRY_W'(i);
      fetch_now[i]       = fetch_r[i];
      wt_now[i]          = wt_r[i];
      read_halves_now[i] = read_halves_r[i];
      tail_now[i]        = tail_r[i];
      tail_target_now[i] = tail_target_r[i];
      if (merge_pend[i]) begin
        fetch_now[i]       = fetch_r[i] | merge_r.add_fetch;
        wt_now[i]          = wt_r[i] | merge_r.wt_sectors;
        tail_now[i]        = merge_slot_r;
        tail_target_now[i] = merge_r.target;
        if (!merge_r.target.is_write) begin
          read_halves_now[i] = read_halves_r[i] | HALVES'(1) << merge_r.target.half;
        end
      end
    end
  end

  // FREE ENTRY
  // The next free entry is kept in a register, always the lowest free one. After an
  // allocation it is the second lowest, unless the walk frees a lower entry.
  logic [ENTRIES-1:0] second_onehot;
  logic [ENTRY_W-1:0] second_entry;
  logic               freed_first;
  logic               freed_second;

  assign second_onehot = lowest_one(~valid_r & ~free_onehot_r);
  assign second_entry  = onehot_index(second_onehot);
  assign freed_first   = free_onehot_r == '0 || walk_entry_r < free_entry_r;
  assign freed_second  = second_onehot == '0 || walk_entry_r < second_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_onehot_r <= ENTRIES'(1);
      free_entry_r  <= '0;
    end else if (walk_fire && walk_last && (i_alloc_valid ? freed_second : freed_first)) begin
      free_onehot_r <= free_hit;
      free_entry_r  <= walk_entry_r;
    end else if (i_alloc_valid) begin
      free_onehot_r <= second_onehot;
      free_entry_r  <= second_entry;
    end
  end

  assign o_free_entry = free_entry_r;
  assign o_free_count = free_count_r;

  // ENTRY UPDATE
  // The free entry holds nothing, so it takes the allocation fields in every cycle
  // and only its valid bit waits for the allocation, which is decided late in T2.
  logic [ENTRY_CNT_W-1:0] free_count_less;
  logic [ENTRY_CNT_W-1:0] free_count_more;

  assign free_count_less = free_count_r - 1'b1;
  assign free_count_more = free_count_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      allocating_r  <= '0;
      closed_r      <= '0;
      superseded_r  <= '0;
      quiet_r       <= '0;
      issued_r      <= '0;
      filled_r      <= '0;
      started_r     <= '0;
      error_r       <= '0;
      held_r        <= '0;
      parked_r      <= '0;
      chain_error_r <= '0;
      free_count_r  <= ENTRY_CNT_W'(ENTRIES);
      for (int i = 0; i < ENTRIES; i++) begin
        line_r[i]        <= '0;
        way_r[i]         <= '0;
        scope_r[i]       <= SCOPE_DIE;
        epoch_r[i]       <= '0;
        fetch_r[i]       <= '0;
        copied_r[i]      <= '0;
        wt_r[i]          <= '0;
        read_halves_r[i] <= '0;
        wait_r[i]        <= '0;
        successor_r[i]   <= '0;
        head_r[i]        <= '0;
        tail_r[i]        <= '0;
        tail_target_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        // An entry that is not held takes the free entry in every cycle, so a hold in
        // this cycle finds its successor already loaded and needs no late enable.
        successor_r[i] <= held_r[i] ? successor_now[i] : free_entry_r;

        if (free_onehot_r[i]) begin
          valid_r[i]       <= i_alloc_valid;
          line_r[i]        <= i_alloc.line;
          allocating_r[i]  <= i_alloc.allocating;
          way_r[i]         <= i_alloc.way;
          scope_r[i]       <= i_alloc.scope;
          epoch_r[i]       <= i_alloc.epoch;
          closed_r[i]      <= i_alloc.closed;
          superseded_r[i]  <= 1'b0;
          quiet_r[i]       <= i_alloc.quiet;
          fetch_r[i]       <= i_alloc.fetch;
          copied_r[i]      <= i_alloc.copied;
          wt_r[i]          <= i_alloc.wt_sectors;
          read_halves_r[i] <= i_alloc.target.is_write ? '0 : HALVES'(1) << i_alloc.target.half;
          issued_r[i]      <= 1'b0;
          filled_r[i]      <= 1'b0;
          started_r[i]     <= 1'b0;
          error_r[i]       <= 1'b0;
          held_r[i]        <= 1'b0;
          parked_r[i]      <= 1'b0;
          chain_error_r[i] <= 1'b0;
          wait_r[i]        <= '0;
          head_r[i]        <= slot_new;
          tail_r[i]        <= slot_new;
          tail_target_r[i] <= i_alloc.target;
        end else begin
          if (free_hit[i]) begin
            valid_r[i] <= 1'b0;
          end
          if (close_hit[i]) begin
            closed_r[i] <= 1'b1;
          end
          if (supersede_hit[i]) begin
            superseded_r[i] <= 1'b1;
          end
          if (release_hit[i]) begin
            held_r[i]        <= 1'b0;
            chain_error_r[i] <= push_error;
          end
          if (hold_hit[i] || redirect_hit[i]) begin
            held_r[i] <= 1'b1;
          end
          if (last_hit[i] && (held_r[i] || hold_hit[i])) begin
            parked_r[i] <= 1'b1;
          end
          if (resume_onehot[i]) begin
            parked_r[i] <= 1'b0;
          end
          if (merge_pend[i]) begin
            fetch_r[i]       <= fetch_now[i];
            wt_r[i]          <= wt_now[i];
            read_halves_r[i] <= read_halves_now[i];
            tail_r[i]        <= tail_now[i];
            tail_target_r[i] <= tail_target_now[i];
          end
          if (issue_hit[i]) begin
            issued_r[i] <= 1'b1;
          end
          if (beat_hit[i]) begin
            started_r[i] <= 1'b1;
          end
          if (beat_hit[i] && i_fill.error) begin
            error_r[i] <= 1'b1;
          end
          if (last_hit[i]) begin
            filled_r[i] <= 1'b1;
          end
          if (mark_hit[i]) begin
            wait_r[i] <= wait_r[i] | mark_bit;
          end
        end
      end
      if (i_alloc_valid != (walk_fire && walk_last)) begin
        free_count_r <= i_alloc_valid ? free_count_less : free_count_more;
      end
    end
  end

  // ADDRESS CAM
  logic [ENTRIES-1:0][SECTORS-1:0] read_sectors;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      read_sectors[i] = half_sectors(read_halves_now[i]);
    end
  end

  bzm_mshr_cam u_cam (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lookup       (i_lookup),
      .o_t2           (o_t2),
      .o_t2_line_match(t2_line_match),
      .i_valid        (valid_r),
      .i_line         (line_r),
      .i_allocating   (allocating_r),
      .i_way          (way_r),
      .i_scope        (scope_r),
      .i_closed       (closed_r),
      .i_superseded   (superseded_r),
      .i_issued       (issued_r),
      .i_filled       (filled_r),
      .i_started      (started_r),
      .i_fetch        (fetch_now),
      .i_copied       (copied_r),
      .i_wt           (wt_now),
      .i_read         (read_sectors),
      .i_alloc_valid  (i_alloc_valid),
      .i_alloc_entry  (free_entry_r),
      .i_alloc        (i_alloc),
      .i_merge_valid  (i_merge_valid),
      .i_merge        (i_merge),
      .i_close        (i_close),
      .i_issue_valid  (ar_fire),
      .i_issue_entry  (ar_entry_r),
      .i_beat_valid   (beat_fire),
      .i_beat_entry   (i_fill.entry),
      .i_fill_done    (last_fire),
      .i_fill_entry   (i_fill.entry),
      .i_free_valid   (walk_fire && walk_last),
      .i_free_entry   (walk_entry_r)
  );

  // READ ISSUE
  // The request leaves from registers, filled from the queue head or straight from an
  // allocation when the queue is empty. Only sectors that a merge adds in the cycle of
  // the handshake are ORed in after the register, because the read must carry them.
  logic                 ar_queue_valid;
  logic   [ENTRY_W-1:0] ar_queue_entry;
  logic                 ar_queue_push;
  logic                 ar_queue_pop;
  logic                 ar_load;
  logic   [ LINE_W-1:0] ar_line_r;
  logic   [SECTORS-1:0] ar_fetch_r;
  scope_e               ar_scope_r;
  logic   [SECTORS-1:0] ar_add_fetch;
  logic   [SECTORS-1:0] head_add_fetch;

  bzm_mshr_fifo #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_ar_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(i_alloc_valid),
      .i_push (ar_queue_push),
      .i_data (free_entry_r),
      .i_pop  (ar_queue_pop),
      .o_valid(ar_queue_valid),
      .o_data (ar_queue_entry)
  );

  assign ar_load = !ar_valid_r || ar_fire;
  assign ar_queue_pop = ar_load && ar_queue_valid;
  assign ar_queue_push = i_alloc_valid && !(ar_load && !ar_queue_valid);
  assign ar_add_fetch = (i_merge_valid && i_merge.entry == ar_entry_r) ? i_merge.add_fetch : '0;
  assign head_add_fetch = (i_merge_valid && i_merge.entry == ar_queue_entry) ? i_merge.add_fetch : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_entry_r <= '0;
      ar_line_r  <= '0;
      ar_fetch_r <= '0;
      ar_scope_r <= SCOPE_DIE;
    end else if (!ar_load) begin
      ar_fetch_r <= ar_fetch_r | ar_add_fetch;
    end else if (ar_queue_valid) begin
      ar_valid_r <= 1'b1;
      ar_entry_r <= ar_queue_entry;
      ar_line_r  <= line_r[ar_queue_entry];
      ar_fetch_r <= fetch_now[ar_queue_entry] | head_add_fetch;
      ar_scope_r <= scope_r[ar_queue_entry];
    end else begin
      ar_valid_r <= i_alloc_valid;
      ar_entry_r <= free_entry_r;
      ar_line_r  <= i_alloc.line;
      ar_fetch_r <= i_alloc.fetch;
      ar_scope_r <= i_alloc.scope;
    end
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar.line  = ar_line_r;
  assign o_ar.fetch = ar_fetch_r | ar_add_fetch;
  assign o_ar.scope = ar_scope_r;
  assign o_ar.entry = ar_entry_r;

  // FILL
  logic [ENTRY_W-1:0] fill_entry;
  logic               fill_superseded;
  logic               fill_error;

  assign fill_entry = i_fill.entry;

  // A supersede in the same cycle counts ahead of the beat, so the beat goes to the
  // fill buffer alone and a last beat makes no tag update.
  assign fill_superseded = superseded_r[fill_entry]
                        || (i_alloc_valid && i_alloc.supersede && writer_now[fill_entry]);
  assign fill_error      = error_r[fill_entry] || i_fill.error;

  // An error beat of an allocating entry writes nothing into the way. The sector
  // is poisoned at the last beat, and targets of earlier entries of the line that
  // have still to read it from the array keep finding the bytes they were filled with.
  always_comb begin
    o_fill_info            = '0;
    o_fill_info.set        = line_set(line_r[fill_entry]);
    o_fill_info.way        = way_r[fill_entry];
    o_fill_info.allocating = allocating_r[fill_entry];
    o_fill_info.in_fetch   = fetch_now[fill_entry][i_fill.sector]
                          && !(i_fill.error && allocating_r[fill_entry]);
    o_fill_info.superseded = fill_superseded;
  end

  always_comb begin
    o_tag_fill_valid = last_fire && allocating_r[fill_entry] && !fill_superseded;
    o_tag_fill = '0;
    o_tag_fill.set = line_set(line_r[fill_entry]);
    o_tag_fill.way = way_r[fill_entry];
    o_tag_fill.valid = fetch_now[fill_entry];
    // A write target merged in the last beat's cycle is part of this fill, so its
    // sectors must leave the fill dirty too.
    o_tag_fill.dirty  = wt_now[fill_entry]
                      | (i_merge_valid && i_merge.entry == fill_entry ? i_merge.wt_sectors : '0);
    o_tag_fill.poison = fill_error ? fetch_now[fill_entry] : '0;
    o_tag_fill.scope = scope_r[fill_entry];
    o_tag_fill.epoch = epoch_r[fill_entry];
  end

  always_comb begin
    o_fill_done_valid     = last_fire;
    o_fill_done           = '0;
    o_fill_done.entry     = fill_entry;
    o_fill_done.scope     = scope_r[fill_entry];
    o_fill_done.wait_mask = wait_r[fill_entry] | (mark_hit[fill_entry] ? mark_bit : '0);
    o_fill_done.error     = fill_error;
  end

  // TARGET TABLE
  // Appending writes the old tail's record, now complete with its next pointer.
  logic                 table_re;
  logic  [TARGET_W-1:0] table_raddr;
  logic  [  SLOT_W-1:0] table_rdata;
  logic                 table_we;
  logic  [TARGET_W-1:0] table_waddr;
  slot_t                table_wslot;
  slot_t                table_rslot;

  // A walk can read the slot that the registered merge writes, when the merge came in
  // the cycle of the last beat, so such a read takes the written record instead.
  logic                 table_bypass_r;
  slot_t                table_bypass_slot_r;

  assign table_we           = merge_valid_r;
  assign table_waddr        = tail_r[merge_r.entry];
  assign table_wslot.target = tail_target_r[merge_r.entry];
  assign table_wslot.next   = merge_slot_r;
  assign table_rslot        = table_bypass_r ? table_bypass_slot_r : slot_t'(table_rdata);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_bypass_r      <= 1'b0;
      table_bypass_slot_r <= '0;
    end else if (table_re) begin
      table_bypass_r      <= table_we && table_raddr == table_waddr;
      table_bypass_slot_r <= table_wslot;
    end
  end

  bzm_ram_1r1w #(
      .DEPTH(TARGETS),
      .WIDTH(SLOT_W)
  ) u_table (
      .i_clk  (i_clk),
      .i_re   (table_re),
      .i_raddr(table_raddr),
      .o_rdata(table_rdata),
      .i_we   (table_we),
      .i_waddr(table_waddr),
      .i_wdata(table_wslot),
      .i_wmask({SLOT_W{1'b1}})
  );

  // WALK ORDER
  // An entry that handed its write targets over walks only once its successor has been
  // pushed here, because the write targets are answered only when the line holds their
  // bytes. When the successor is superseded in turn, every entry waiting for it waits
  // for the newest entry instead, so a successor is never held itself. A held entry
  // that is already filled is parked and pushed in a cycle with no last beat.
  // The parked entry to push is picked a cycle ahead, because the pick is a priority
  // search over every entry. A picked entry stays ready until its push.
  assign resume_ready   = parked_r & ~held_r;
  assign resume_fire    = pick_valid_r && !last_fire;
  assign resume_onehot  = resume_fire ? pick_onehot_r : '0;
  assign pick_take      = !pick_valid_r || resume_fire;
  assign pick_nxt       = lowest_one(resume_ready & ~pick_onehot_r);
  assign fill_writer    = writer_now[fill_entry] && !superseded_r[fill_entry];
  assign push_candidate = last_fire ? !held_r[fill_entry] : pick_valid_r;
  assign push_entry     = last_fire ? fill_entry : pick_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r  <= 1'b0;
      pick_onehot_r <= '0;
      pick_entry_r  <= '0;
      pick_error_r  <= 1'b0;
    end else if (pick_take) begin
      pick_valid_r  <= pick_nxt != '0;
      pick_onehot_r <= pick_nxt;
      pick_entry_r  <= onehot_index(pick_nxt);
      pick_error_r  <= ((error_r | chain_error_r) & pick_nxt) != '0;
    end
  end

  // A handover in the cycle of the writer's last beat holds it, so only the queue's
  // push sees the late allocation. The release compares use the candidate, and an
  // entry released by it is redirected to the new entry in the same cycle.
  assign push_valid = push_candidate && !(last_fire && handover && fill_writer);
  assign push_error = last_fire ? fill_error || chain_error_r[fill_entry] : pick_error_r;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      release_hit[i] = push_candidate && held_r[i] && successor_now[i] == push_entry;
    end
  end

  // WALK
  // The table is read one cycle ahead of o_walk, from the head of a new entry or the
  // next pointer of the slot being answered, so one target leaves per cycle.
  logic                walk_queue_valid;
  logic [ ENTRY_W-1:0] walk_queue_entry;
  logic                walk_queue_pop;
  logic                walk_valid_r;
  logic [TARGET_W-1:0] walk_slot_r;
  logic [TARGET_W-1:0] walk_tail_r;  // last slot of the walked entry
  logic                walk_advance;
  logic                walk_continue;

  bzm_mshr_fifo #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_walk_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_write(push_candidate),
      .i_push (push_valid),
      .i_data (push_entry),
      .i_pop  (walk_queue_pop),
      .o_valid(walk_queue_valid),
      .o_data (walk_queue_entry)
  );

  // A walk shows its first target two cycles after the last merge into its entry, so
  // the entry's tail is final in the view of the registered merge when the walk takes
  // the entry. The tail is taken then, to keep the select of 128 tails off the walk's
  // last target, which frees the entry.
  assign walk_last      = walk_slot_r == walk_tail_r;
  assign walk_fire      = walk_valid_r && i_walk_ready;
  assign walk_advance   = !walk_valid_r || i_walk_ready;
  assign walk_continue  = walk_valid_r && !walk_last;
  assign walk_queue_pop = walk_advance && !walk_continue && walk_queue_valid;
  assign table_re       = walk_advance && (walk_continue || walk_queue_valid);
  assign table_raddr    = walk_continue ? table_rslot.next : head_r[walk_queue_entry];
  assign slot_give      = walk_fire;
  assign slot_given     = walk_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_valid_r <= 1'b0;
      walk_entry_r <= '0;
      walk_slot_r  <= '0;
      walk_tail_r  <= '0;
    end else if (walk_advance) begin
      walk_valid_r <= table_re;
      if (walk_queue_pop) begin
        walk_entry_r <= walk_queue_entry;
        walk_tail_r  <= tail_now[walk_queue_entry];
      end
      if (table_re) begin
        walk_slot_r <= table_raddr;
      end
    end
  end

  // WALK STATUS
  // A write target of a superseded entry reaches the line only by the successor's fill, so
  // it takes that fill's status and not its own entry's. A read target keeps its entry's
  // status and adds the successor's when its half holds write-target bytes, because its
  // data then carries the bytes of a write that may fail.
  target_t walk_target;
  logic    walk_write_error;
  logic    walk_read_error;

  assign walk_target      = walk_last ? tail_target_r[walk_entry_r] : table_rslot.target;
  assign walk_write_error = superseded_r[walk_entry_r] ? chain_error_r[walk_entry_r]
                                                       : error_r[walk_entry_r];
  assign walk_read_error  = error_r[walk_entry_r]
                         || (chain_error_r[walk_entry_r]
                             && (half_sectors(HALVES'(1) << walk_target.half)
                                 & wt_r[walk_entry_r]) != '0);

  always_comb begin
    o_walk            = '0;
    o_walk.target     = walk_target;
    o_walk.entry      = walk_entry_r;
    o_walk.from_array = allocating_r[walk_entry_r] && !superseded_r[walk_entry_r];
    o_walk.set        = line_set(line_r[walk_entry_r]);
    o_walk.way        = way_r[walk_entry_r];
    o_walk.error      = walk_target.is_write ? walk_write_error : walk_read_error;
    o_walk.last       = walk_last;
    o_walk.quiet      = quiet_r[walk_entry_r] && walk_slot_r == head_r[walk_entry_r];
  end

  assign o_walk_valid  = walk_valid_r;
  assign o_freed_valid = walk_fire && walk_last;
  assign o_freed       = walk_entry_r;

  // UNUSED FIELDS
  logic unused_inputs;
  assign unused_inputs = ^{i_alloc.group, i_fill.data, i_close.slot};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Shadow state for the checks only.
  logic [TARGETS-1:0] slot_busy_r;
  logic [ENTRIES-1:0] merge_hit;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      merge_hit[i] = i_merge_valid && i_merge.entry == ENTRY_W'(i);
    end
  end

  logic [TARGET_CNT_W-1:0] target_count_r[ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        target_count_r[i] <= '0;
      end
    end else begin
      if (slot_give) begin
        slot_busy_r[slot_given] <= 1'b0;
      end
      if (slot_take) begin
        slot_busy_r[slot_new] <= 1'b1;
      end
      for (int i = 0; i < ENTRIES; i++) begin
        if (i_alloc_valid && free_onehot_r[i]) begin
          target_count_r[i] <= TARGET_CNT_W'(1);
        end else if (merge_hit[i] && !(walk_fire && walk_entry_r == ENTRY_W'(i))) begin
          target_count_r[i] <= target_count_r[i] + 1'b1;
        end else if (walk_fire && walk_entry_r == ENTRY_W'(i) && !merge_hit[i]) begin
          target_count_r[i] <= target_count_r[i] - 1'b1;
        end
      end
    end
  end

  logic [ENTRIES-1:0] open_now;

  assign open_now = valid_r & ~closed_r & ~superseded_r & ~filled_r;

  function automatic int unsigned open_count(input scope_e scope);
    int unsigned count;
    count = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      count = count + 32'(line_now[i] && open_now[i] && scope_r[i] == scope);
    end
    return count;
  endfunction

  a_alloc_has_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> free_count_r != '0)
  else $error("bzm_mshr: allocation with no free entry");
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(free_count_r) == ENTRIES - $countones(
      valid_r
  ))
  else $error("bzm_mshr: free entry count %0d does not match the valid bits", free_count_r);
  a_take_has_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_take |-> o_target_free_count != '0)
  else $error("bzm_mshr: target added with no free slot");
  a_alloc_or_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_alloc_valid && i_merge_valid))
  else $error("bzm_mshr: allocation and merge in one cycle");
  a_free_entry_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_onehot_r == lowest_one(
      ~valid_r
  ) && free_entry_r == onehot_index(
      free_onehot_r
  ))
  else $error("bzm_mshr: next free entry %0d is not the lowest free one", free_entry_r);
  logic [ENTRIES-1:0] held_lost;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      held_lost[i] = held_r[i] && (!valid_r[successor_now[i]] || successor_now[i] == ENTRY_W'(i)
                                   || held_r[successor_now[i]]);
    end
  end

  a_held_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_lost == '0)
  else $error("bzm_mshr: held entry waits for a free entry, itself or a held entry");
  a_held_superseded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (held_r & ~(valid_r & superseded_r)) == '0 && (parked_r & ~(valid_r & filled_r)) == '0)
  else $error("bzm_mshr: held or parked entry that is not superseded or not filled");
  a_walk_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid |-> !held_r[walk_entry_r] && !parked_r[walk_entry_r])
  else $error("bzm_mshr: walk of entry %0d before its successor was released", walk_entry_r);
  a_push_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid |-> valid_r[push_entry] && !held_r[push_entry])
  else $error("bzm_mshr: walk queue push of entry %0d, free or held", push_entry);
  a_superseded_no_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_fire && superseded_r[fill_entry] |-> o_fill_info.superseded && !o_tag_fill_valid)
  else $error("bzm_mshr: beat of superseded entry %0d sent to the array", fill_entry);
  a_supersede_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && i_alloc.allocating && (writer_now & ~superseded_r) != '0 |-> i_alloc.supersede)
  else $error("bzm_mshr: second allocating entry on a line without superseding the first");
  a_merge_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge_valid |-> open_now[i_merge.entry])
  else
    $error("bzm_mshr: merge into entry %0d, which is free, filled, closed or superseded",
           i_merge.entry);
  a_add_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_merge_valid && i_merge.add_fetch != '0
    |-> !issued_r[i_merge.entry] && !allocating_r[i_merge.entry])
  else $error("bzm_mshr: sectors added to entry %0d after issue", i_merge.entry);
  a_slot_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_take |-> !slot_busy_r[slot_new])
  else $error("bzm_mshr: slot %0d handed out twice", slot_new);
  a_slot_no_double_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_give |-> slot_busy_r[slot_given])
  else $error("bzm_mshr: slot %0d freed while free", slot_given);
  a_walk_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid |-> target_count_r[walk_entry_r] != '0)
  else $error("bzm_mshr: walk of entry %0d beyond its targets", walk_entry_r);
  a_walk_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_valid_r |-> walk_tail_r == tail_r[walk_entry_r])
  else $error("bzm_mshr: entry %0d changed its tail during its walk", walk_entry_r);
  a_walk_last_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid && walk_last |-> target_count_r[walk_entry_r] == TARGET_CNT_W'(1))
  else $error("bzm_mshr: entry %0d reaches its tail with targets left", walk_entry_r);
  a_walk_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid |-> valid_r[walk_entry_r] && filled_r[walk_entry_r])
  else $error("bzm_mshr: walk of entry %0d before its fill", walk_entry_r);
  a_walk_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid && !i_walk_ready |=> o_walk_valid && $stable(
      o_walk
  ))
  else $error("bzm_mshr: walk output changed while stalled");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready
    |=> o_ar_valid && o_ar.entry == $past(
      o_ar.entry
  ) && o_ar.line == $past(
      o_ar.line
  ) && o_ar.scope == $past(
      o_ar.scope
  ) && (o_ar.fetch & $past(
      o_ar.fetch
  )) == $past(
      o_ar.fetch
  ))
  else $error("bzm_mshr: read request changed while stalled");
  a_ar_unissued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid |-> valid_r[ar_entry_r] && !issued_r[ar_entry_r])
  else $error("bzm_mshr: read presented for entry %0d, free or issued", ar_entry_r);
  a_fill_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_fire |-> valid_r[fill_entry] && issued_r[fill_entry] && !filled_r[fill_entry])
  else $error("bzm_mshr: fill beat for entry %0d, free, unissued or filled", fill_entry);
  a_table_collision_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    table_re && table_we && table_raddr == table_waddr
    |-> walk_queue_pop && walk_queue_entry == merge_r.entry)
  else
    $error("bzm_mshr: target table slot %0d read while written, outside a new walk", table_raddr);
  a_one_open_die :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_count(SCOPE_DIE) <= 1)
  else $error("bzm_mshr: two merge-open die entries on one line");
  a_one_open_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_count(SCOPE_DEVICE) <= 1)
  else $error("bzm_mshr: two merge-open device entries on one line");
  a_one_open_system :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_count(SCOPE_SYSTEM) <= 1)
  else $error("bzm_mshr: two merge-open system entries on one line");

  // COVER POINTS
  c_merge_adds_sectors :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_merge_valid && i_merge.add_fetch != '0);
  c_open_two_scopes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      open_count(SCOPE_DIE) + open_count(SCOPE_DEVICE) + open_count(SCOPE_SYSTEM) >= 2);
  c_fill_16_targets :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      last_fire && !fill_error && 32'(target_count_r[fill_entry]) >= 16);
  logic [ENTRIES-1:0] second_unstarted;
  logic [ENTRIES-1:0] second_started;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      second_unstarted[i] = supersede_hit[i] && !superseded_r[i] && !started_r[i]
                          && scope_r[i] < i_alloc.scope;
      second_started[i]   = supersede_hit[i] && !superseded_r[i] && started_r[i]
                          && scope_r[i] < i_alloc.scope;
    end
  end

  c_entries_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) free_count_r == '0);
  c_targets_full_entries_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_target_free_count == '0 && free_count_r != '0);
  c_error_fill_16_targets :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      last_fire && fill_error && 32'(target_count_r[fill_entry]) >= 16);
  c_second_entry_before_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) second_unstarted != '0);
  c_second_entry_after_beat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) second_started != '0);

  // Only an allocation opens an entry, so checking each new open entry against all
  // others covers every line, not only the looked-up one.
  logic               born_open_r;
  logic [ENTRY_W-1:0] born_entry_r;
  logic [ENTRIES-1:0] open_twin;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      born_open_r <= 1'b0;
    end else begin
      born_open_r <= i_alloc_valid && !i_alloc.closed;
    end
    born_entry_r <= free_entry_r;
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      open_twin[i] = open_now[i] && ENTRY_W'(i) != born_entry_r
                  && line_r[i] == line_r[born_entry_r] && scope_r[i] == scope_r[born_entry_r];
    end
  end

  a_open_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    born_open_r && open_now[born_entry_r] |-> open_twin == '0)
  else $error("bzm_mshr: new entry %0d is a second merge-open entry of its line and scope",
              born_entry_r);

  // Write targets left in a superseded entry must have been handed over, because they
  // take their status from the successor chain alone.
  logic [ENTRIES-1:0] wt_left;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      wt_left[i] = supersede_hit[i] && !superseded_r[i] && wt_now[i] != '0 && !handover;
    end
  end

  a_supersede_hands_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wt_left == '0)
  else $error("bzm_mshr: entry with write targets superseded without a handover");
  a_read_status_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid && !o_walk.target.is_write && error_r[walk_entry_r] |-> o_walk.error)
  else $error("bzm_mshr: read target of entry %0d answered without its own fill error", walk_entry_r);
  c_write_ok_after_older_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid && o_walk.target.is_write && error_r[walk_entry_r] && !o_walk.error);
  c_read_error_from_chain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_walk_valid && !o_walk.target.is_write && !error_r[walk_entry_r] && o_walk.error);
`endif

endmodule
