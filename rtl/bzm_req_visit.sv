// Set visits of the epoch scrubber and of the clean walk of regions that leave write-back.
module bzm_req_visit
  import bzm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REGISTERS
    input  region_t [ REGIONS-1:0] i_regions,
    input  policy_e                i_default_policy,
    input  logic                   i_region_commit,        // REGION_CTRL write in its access phase
    input  logic    [REGION_W-1:0] i_region_commit_index,
    output logic                   o_clean_busy,

    // SCRUBBER
    input  logic [EPOCH_W-1:0] i_epoch,
    output logic               o_scrub_ok,

    // S0 SLOT
    output logic   o_visit_valid,
    output logic   o_visit_hold,   // S0 takes nothing but visits and fences
    output visit_t o_visit,
    input  logic   i_visit_take,

    // T1 AND T2
    input  logic                           i_t1_advance,       // the T1 occupant moves to T2
    input  logic                           i_t1_clean,         // T1 holds a clean visit
    input  logic            [   WAY_W-1:0] i_t1_way,           // first way the visit looks at
    input  tag_entry_t      [    WAYS-1:0] i_t1_entries,
    input  logic                           i_t2_decide,        // T2 holds a visit with current tags
    input  logic                           i_t2_clean,
    input  logic            [   SET_W-1:0] i_t2_set,
    input  tag_entry_t      [    WAYS-1:0] i_t2_entries,
    input  logic            [WB_CNT_W-1:0] i_wb_free_count,
    input  logic            [    WB_W-1:0] i_wb_free_idx,
    output tag_ways_write_t                o_tag_write,
    output logic                           o_dcmd_valid,
    output dcmd_t                          o_dcmd,
    output logic                           o_wb_alloc_valid,
    output wb_alloc_t                      o_wb_alloc,
    output logic                           o_evt_poison_drop,
    input  logic                           i_evict_valid,      // a request evicts a dirty line

    // DRAIN
    output logic               o_drain_gen,           // generation of writes accepted now
    input  logic               i_write_accept,
    input  logic               i_write_done,          // a write leaves T2 for good
    input  logic               i_write_done_gen,
    input  logic               i_write_target_valid,  // a write becomes a write target
    input  logic [ENTRY_W-1:0] i_write_target_entry,
    input  logic               i_freed_valid,
    input  logic [ENTRY_W-1:0] i_freed,
    input  logic               i_b_valid,
    input  logic [   WB_W-1:0] i_b_idx
);

  // visits per epoch wrap, counted modulo 512
  localparam int unsigned VISIT_COUNT_W = EPOCH_W - $clog2(SCRUB_INTERVAL);
  localparam int unsigned DRAIN_CNT_W = RQ_CNT_W + 1;

  typedef enum logic [1:0] {
    STEP_SET  = 2'd0,  // on to the next set
    STEP_WAY  = 2'd1,  // on to the way after the pick
    STEP_LOOK = 2'd2,  // visit the picked way again, its policy now known
    STEP_STAY = 2'd3   // visit again for a write buffer entry
  } step_e;

  typedef enum logic [2:0] {
    CLEAN_IDLE    = 3'd0,
    CLEAN_DRAIN   = 3'd1,  // writes of the old generation
    CLEAN_ENTRIES = 3'd2,  // entries holding their write targets
    CLEAN_WALK    = 3'd3,
    CLEAN_FINISH  = 3'd4   // last B of the walk's write-backs
  } clean_state_e;

  function automatic logic [WAY_W-1:0] encode_way(input logic [WAYS-1:0] onehot);
    logic [WAY_W-1:0] result;
    result = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (onehot[w]) begin
        result |= WAY_W'(w);
      end
    end
    return result;
  endfunction

  // SCRUBBER STATE
  logic [VISIT_COUNT_W-1:0] scrub_count_r;  // visits made, modulo 512
  logic [VISIT_COUNT_W-1:0] scrub_next_r;  // one more
  logic scrub_due_r;  // a visit was due in the cycle before
  logic scrub_sent_r;  // a scrubber visit is in the pipeline
  logic [VISIT_COUNT_W-1:0] epoch_visits;

  // CLEAN WALK STATE
  clean_state_e state_r;
  logic [SET_W-1:0] walk_set_r;
  logic [WAY_W-1:0] walk_way_r;
  logic clean_sent_r;  // a clean visit is in the pipeline
  logic clean_stale_r;  // that visit belongs to a restarted walk
  logic gen_r;
  logic flip_r;  // a generation flip is owed
  logic [DRAIN_CNT_W-1:0] drain_count_r[2];
  logic [ENTRIES-1:0] target_entries_r;  // hold write targets
  logic [ENTRIES-1:0] target_entries_nxt;
  logic [ENTRIES-1:0] drain_entries_r;  // the ones the drain waits for
  logic [WB_ENTRIES-1:0] clean_writes_r;  // write buffer entries of the walk before B
  logic [WB_ENTRIES-1:0] clean_writes_nxt;
  logic [WB_ENTRIES-1:0] evictions_r;  // evictions of requests before B
  logic [WB_ENTRIES-1:0] evictions_nxt;
  logic [WB_ENTRIES-1:0] finish_writes_r;  // the ones the finish waits for
  logic [WB_ENTRIES-1:0] finish_writes_nxt;

  // EVENTS, registered to keep the request port and the T2 decision off the counters
  logic accept_r;  // a write accepted
  logic accept_gen_r;
  logic done_r;  // a write done at T2
  logic done_gen_r;
  logic target_r;  // a write became a write target
  logic [ENTRY_W-1:0] target_entry_r;
  logic evict_r;  // a request evicted a dirty line
  logic [WB_W-1:0] evict_idx_r;
  step_e step_r;  // how the last clean visit moves the walk
  logic known_valid_r;  // the policy of a line in the current set is known
  logic [WAYS-1:0] known_pick_r;
  logic [TAG_W-1:0] known_tag_r;
  logic known_leaves_r;  // its policy is not write-back
  logic clean_left_r;  // the clean visit left T2, done or not
  logic clean_short_r;  // the last clean visit found no free write buffer entry
  logic drain_empty;

  // TRIGGER
  logic commit_r;
  logic [REGION_W-1:0] commit_index_r;
  logic commit_was_wb_r;  // the region was enabled as write-back
  policy_e default_policy_r;
  logic trigger;
  logic region_leaves;
  logic default_leaves;
  logic dirty_seen_r;  // a write was accepted since reset

  // CANDIDATE, T1 TO T2
  logic [WAYS-1:0] t1_dirty;
  logic [WAYS-1:0] t1_eligible;
  logic [WAYS-1:0] t1_pick;
  logic [WAYS-1:0] pick_r;
  logic pick_more_r;  // another dirty way above the pick

  // T2
  tag_entry_t picked;
  logic picked_same;
  logic [SECTORS-1:0] picked_dirty;
  logic [SECTORS-1:0] write_back;
  logic [SECTORS-1:0] dropped;
  logic [LINE_W-1:0] picked_line;
  logic leaves_wb;
  logic clean_act;
  logic clean_go;
  logic clean_visit;
  logic second;
  logic same_known;
  logic learn;
  step_e step;
  logic scrub_done;
  logic [WAYS-1:0] demote;

  // SCRUBBER
  // Visits are due against the epoch itself, so the acquires need no count of their
  // own. Two visits owed make one overdue and hold wide acquires. The due flag is
  // registered to keep it off the request port's ready.
  assign epoch_visits = i_epoch[EPOCH_W-1:EPOCH_W-VISIT_COUNT_W];
  assign o_scrub_ok   = epoch_visits == scrub_count_r || epoch_visits == scrub_next_r;

  // S0 SLOT
  // Write-through writes can keep every write buffer entry busy, so a line short of
  // one closes S0 to requests other than fences until its visit has taken the next
  // entry to be freed.
  assign o_visit_hold = clean_short_r;

  always_comb begin
    o_visit_valid = 1'b0;
    o_visit.clean = 1'b0;
    o_visit.set   = scrub_count_r[SET_W-1:0];
    o_visit.way   = '0;
    if (scrub_due_r && !scrub_sent_r) begin
      o_visit_valid = 1'b1;
    end else if (state_r == CLEAN_WALK && !clean_sent_r) begin
      o_visit_valid = 1'b1;
      o_visit.clean = 1'b1;
      o_visit.set   = walk_set_r;
      o_visit.way   = walk_way_r;
    end
  end

  // TRIGGER
  // A REGION_CTRL write is judged in the cycle after it, once the new fields are
  // visible, against the state captured in its own cycle.
  // Until the first write after reset no sector can be dirty, and a change starts
  // no walk.
  assign region_leaves = commit_r && (commit_was_wb_r ||
                                       (i_regions[commit_index_r].enable &&
                                        i_regions[commit_index_r].policy != POLICY_WB));
  assign default_leaves = default_policy_r == POLICY_WB && i_default_policy != POLICY_WB;
  assign trigger = (dirty_seen_r || accept_r) && (region_leaves || default_leaves);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r         <= 1'b0;
      dirty_seen_r     <= 1'b0;
      commit_index_r   <= '0;
      commit_was_wb_r  <= 1'b0;
      default_policy_r <= POLICY_WB;
    end else begin
      commit_r <= i_region_commit;
      commit_index_r <= i_region_commit_index;
      commit_was_wb_r  <= i_regions[i_region_commit_index].enable &&
                          i_regions[i_region_commit_index].policy == POLICY_WB;
      default_policy_r <= i_default_policy;
      dirty_seen_r <= dirty_seen_r || accept_r;
    end
  end

  assign o_clean_busy = state_r != CLEAN_IDLE || trigger;

  // CANDIDATE
  // T1 picks the first way at or above the visit's way that holds dirty sectors. The
  // T2 request ahead can still replace that line, so T2 works on whatever line the
  // way holds by then, with its own tag and dirty bits.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      t1_dirty[w] = i_t1_entries[w].line_valid && |(i_t1_entries[w].valid & i_t1_entries[w].dirty);
      t1_eligible[w] = t1_dirty[w] && WAY_W'(w) >= i_t1_way;
    end
    t1_pick = t1_eligible & ~(t1_eligible - 1'b1);
  end

  always_ff @(posedge i_clk) begin
    if (i_t1_advance && i_t1_clean) begin
      pick_r      <= t1_pick;
      pick_more_r <= (t1_eligible & ~t1_pick) != '0;
    end
  end

  // T2 CLEAN
  always_comb begin
    picked = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (pick_r[w]) begin
        picked |= i_t2_entries[w];
      end
    end
  end

  assign picked_same = pick_r != '0 && picked.line_valid;
  assign picked_dirty = picked_same ? picked.valid & picked.dirty : '0;
  assign write_back = picked_dirty & ~picked.poison;
  assign dropped = picked_dirty & picked.poison;
  assign picked_line = {picked.tag, i_t2_set};
  assign leaves_wb = region_policy(
      i_regions, i_default_policy, picked_line[LINE_W-1:REGION_GRAIN_W-OFFSET_W]
  ) != POLICY_WB;

  // The region lookup is too slow to decide the tag write in the same cycle, so a
  // line is first looked up and its policy kept, and written back when the next
  // visit finds the same tag in the same way. A line short of a write buffer entry
  // is visited again.
  // The second visit of a way moves on whatever it finds there. A line replaced in
  // between was written back by its eviction, and the line that replaced it was
  // allocated after the drain, so it can only be dirty where the policy is still
  // write-back. Looking at it again would let traffic hold the walk on one way.
  assign clean_visit = i_t2_decide && i_t2_clean;
  assign second = known_valid_r && pick_r == known_pick_r;
  assign same_known = second && picked_same && picked.tag == known_tag_r;
  assign learn = clean_visit && picked_same && !second;
  assign clean_act = clean_visit && same_known && known_leaves_r && picked_dirty != '0;
  assign clean_go = clean_act && (write_back == '0 || i_wb_free_count != '0);

  always_comb begin
    if (pick_r == '0) begin
      step = STEP_SET;
    end else if (clean_act && !clean_go) begin
      step = STEP_STAY;
    end else if (!second) begin
      step = STEP_LOOK;
    end else if (pick_more_r) begin
      step = STEP_WAY;
    end else begin
      step = STEP_SET;
    end
  end

  // T2 SCRUB
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      demote[w] = i_t2_entries[w].line_valid && i_t2_entries[w].scope != SCOPE_DIE &&
                  i_t2_entries[w].epoch != i_epoch;
    end
  end

  assign scrub_done = i_t2_decide && !i_t2_clean;

  // T2 COMMANDS
  always_comb begin
    o_tag_write           = '0;
    o_tag_write.set       = i_t2_set;
    o_dcmd_valid          = clean_go && write_back != '0;
    o_dcmd                = '0;
    o_dcmd.kind           = DCMD_NONE;
    o_dcmd.set            = i_t2_set;
    o_dcmd.way            = encode_way(pick_r);
    o_dcmd.victim         = 1'b1;
    o_dcmd.victim_sectors = write_back;
    o_dcmd.victim_wb      = i_wb_free_idx;
    o_wb_alloc_valid      = o_dcmd_valid;
    o_wb_alloc            = '0;
    o_wb_alloc.evict      = 1'b1;
    o_wb_alloc.line       = picked_line;
    o_wb_alloc.scope      = picked.scope;
    o_wb_alloc.sectors    = write_back;
    o_evt_poison_drop     = clean_go && dropped != '0;
    if (clean_go) begin
      o_tag_write.valid      = 1'b1;
      o_tag_write.ways       = pick_r;
      o_tag_write.mask.dirty = '1;
    end else if (scrub_done) begin
      o_tag_write.valid      = demote != '0;
      o_tag_write.ways       = demote;
      o_tag_write.data.scope = SCOPE_DIE;
      o_tag_write.mask.scope = scope_e'('1);
    end
  end

  // DRAIN
  // The older generation is empty once its count and a registered acceptance are.
  assign o_drain_gen = gen_r;
  assign drain_empty = drain_count_r[!gen_r] == '0 && !(accept_r && accept_gen_r != gen_r);

  always_comb begin
    target_entries_nxt = target_entries_r;
    if (i_freed_valid) begin
      target_entries_nxt[i_freed] = 1'b0;
    end
    if (target_r) begin
      target_entries_nxt[target_entry_r] = 1'b1;
    end
  end

  always_comb begin
    clean_writes_nxt = clean_writes_r;
    if (i_b_valid) begin
      clean_writes_nxt[i_b_idx] = 1'b0;
    end
    if (o_wb_alloc_valid) begin
      clean_writes_nxt[i_wb_free_idx] = 1'b1;
    end
  end

  // FINISH
  // An eviction writes back the dirty sectors of its line like the walk would, so
  // the finish also waits for every eviction allocated up to the last visit.
  // Requests reach the vector a cycle late, from a register, to keep the T2 decision
  // off it. Their B is never that early.
  always_comb begin
    evictions_nxt = evictions_r;
    finish_writes_nxt = finish_writes_r;
    if (i_b_valid) begin
      evictions_nxt[i_b_idx] = 1'b0;
      finish_writes_nxt[i_b_idx] = 1'b0;
    end
    if (evict_r) begin
      evictions_nxt[evict_idx_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_count_r    <= '0;
      scrub_next_r     <= VISIT_COUNT_W'(1);
      scrub_due_r      <= 1'b0;
      scrub_sent_r     <= 1'b0;
      state_r          <= CLEAN_IDLE;
      walk_set_r       <= '0;
      walk_way_r       <= '0;
      clean_sent_r     <= 1'b0;
      clean_stale_r    <= 1'b0;
      gen_r            <= 1'b0;
      flip_r           <= 1'b0;
      drain_count_r[0] <= '0;
      drain_count_r[1] <= '0;
      target_entries_r <= '0;
      drain_entries_r  <= '0;
      clean_writes_r   <= '0;
      evictions_r      <= '0;
      finish_writes_r  <= '0;
      evict_r          <= 1'b0;
      evict_idx_r      <= '0;
      accept_r         <= 1'b0;
      accept_gen_r     <= 1'b0;
      done_r           <= 1'b0;
      done_gen_r       <= 1'b0;
      target_r         <= 1'b0;
      target_entry_r   <= '0;
      step_r           <= STEP_SET;
      known_valid_r    <= 1'b0;
      known_pick_r     <= '0;
      known_tag_r      <= '0;
      known_leaves_r   <= 1'b0;
      clean_left_r     <= 1'b0;
      clean_short_r    <= 1'b0;
    end else begin
      accept_r       <= i_write_accept;
      accept_gen_r   <= gen_r;
      done_r         <= i_write_done;
      done_gen_r     <= i_write_done_gen;
      target_r       <= i_write_target_valid;
      target_entry_r <= i_write_target_entry;
      evict_r        <= i_evict_valid;
      evict_idx_r    <= i_wb_free_idx;
      if (clean_visit) begin
        step_r <= step;
      end
      if (trigger || (clean_visit && (step == STEP_SET || step == STEP_WAY))) begin
        known_valid_r <= 1'b0;
      end else if (learn && !clean_stale_r) begin
        known_valid_r  <= 1'b1;
        known_pick_r   <= pick_r;
        known_tag_r    <= picked.tag;
        known_leaves_r <= leaves_wb;
      end
      clean_left_r <= i_t2_decide && i_t2_clean;
      // The wait for a write buffer entry also ends when the line is gone by the
      // next visit, which then moves on without one.
      if (trigger) begin
        clean_short_r <= 1'b0;
      end else if (clean_visit && !clean_stale_r) begin
        clean_short_r <= step == STEP_STAY;
      end

      // scrubber
      if (i_visit_take && !o_visit.clean) begin
        scrub_sent_r <= 1'b1;
      end else if (scrub_done) begin
        scrub_sent_r <= 1'b0;
      end
      if (scrub_done) begin
        scrub_count_r <= scrub_next_r;
        scrub_next_r  <= scrub_next_r + 1'b1;
      end
      scrub_due_r <= epoch_visits != (scrub_done ? scrub_next_r : scrub_count_r);

      // drain counts, by the generation each write carries
      for (int g = 0; g < 2; g++) begin
        drain_count_r[g] <= drain_count_r[g] + DRAIN_CNT_W'(accept_r && accept_gen_r == 1'(g))
                          - DRAIN_CNT_W'(done_r && done_gen_r == 1'(g));
      end
      target_entries_r <= target_entries_nxt;
      clean_writes_r   <= clean_writes_nxt;
      evictions_r      <= evictions_nxt;
      finish_writes_r  <= finish_writes_nxt;
      if (i_freed_valid) begin
        drain_entries_r[i_freed] <= 1'b0;
      end

      // clean visits in the pipeline
      if (i_visit_take && o_visit.clean) begin
        clean_sent_r <= 1'b1;
      end else if (clean_left_r) begin
        clean_sent_r <= 1'b0;
      end
      if (trigger && ((clean_sent_r && !clean_left_r) || (i_visit_take && o_visit.clean))) begin
        clean_stale_r <= 1'b1;
      end else if (i_visit_take && o_visit.clean) begin
        clean_stale_r <= 1'b0;
      end

      // walk
      if (trigger) begin
        state_r    <= CLEAN_DRAIN;
        flip_r     <= 1'b1;
        walk_set_r <= '0;
        walk_way_r <= '0;
      end else begin
        unique case (state_r)
          CLEAN_DRAIN: begin
            if (drain_empty) begin
              if (flip_r) begin
                gen_r  <= !gen_r;
                flip_r <= 1'b0;
              end else begin
                drain_entries_r <= target_entries_nxt;
                state_r         <= CLEAN_ENTRIES;
              end
            end
          end
          CLEAN_ENTRIES: begin
            if (drain_entries_r == '0) begin
              state_r <= CLEAN_WALK;
            end
          end
          CLEAN_WALK: begin
            if (clean_left_r && !clean_stale_r) begin
              unique case (step_r)
                STEP_WAY:  walk_way_r <= encode_way(pick_r) + 1'b1;
                STEP_LOOK: walk_way_r <= encode_way(pick_r);
                STEP_SET: begin
                  walk_way_r <= '0;
                  walk_set_r <= walk_set_r + 1'b1;
                  if (walk_set_r == SET_W'(SETS - 1)) begin
                    state_r         <= CLEAN_FINISH;
                    finish_writes_r <= clean_writes_nxt | evictions_nxt;
                  end
                end
                default: begin
                end
              endcase
            end
          end
          CLEAN_FINISH: begin
            if (finish_writes_nxt == '0) begin
              state_r <= CLEAN_IDLE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [VISIT_COUNT_W-1:0] scrub_owed;
  assign scrub_owed = epoch_visits - scrub_count_r;

  a_scrub_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_next_r == scrub_count_r + 1'b1)
  else $error("bzm_req_visit: scrubber count and its successor disagree");
  a_scrub_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_owed <= VISIT_COUNT_W'(2))
  else $error("bzm_req_visit: scrubber %0d visits behind", scrub_owed);
  a_take_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_visit_take |-> o_visit_valid)
  else $error("bzm_req_visit: visit taken without an offer");
  a_visit_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_t2_decide |-> (i_t2_clean ? clean_sent_r : scrub_sent_r))
  else $error("bzm_req_visit: visit decided that was never sent");
  a_drain_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r |-> drain_count_r[done_gen_r] != '0)
  else $error("bzm_req_visit: write done that was never counted");
  a_wb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_alloc_valid |-> i_wb_free_count != '0 && !clean_writes_r[i_wb_free_idx])
  else $error("bzm_req_visit: write-back without a free write buffer entry");
  a_clean_keeps_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tag_write.valid |-> o_tag_write.mask.line_valid == 1'b0 && o_tag_write.mask.tag == '0
                          && o_tag_write.mask.valid == '0)
  else $error("bzm_req_visit: visit changed a line's tag or valid bits");
  c_clean_write_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_alloc_valid);
  a_hold_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_visit_hold |-> state_r == CLEAN_WALK || $past(
      trigger
  ))
  else $error("bzm_req_visit: S0 held outside the walk");
  c_clean_waits_wb :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clean_act && !clean_go);
  c_scrub_demotes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) scrub_done && demote != '0);
  c_walk_restarted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) trigger && state_r != CLEAN_IDLE);

  // Walk time. The bound counts four steps of each visit: entering T1, leaving T1,
  // the T2 decision and the cycle that moves the walk. A set takes at most two
  // visits of each way. Steps of a visit of a restarted walk, and steps taken while
  // a line waits for a write buffer entry, are not counted. Entering T1 is seen a
  // cycle late, which moves no count past the end of the walk.
  localparam int unsigned WALK_BOUND = 4 * 2 * WAYS * SETS;
  localparam int unsigned WALK_CNT_W = $clog2(WALK_BOUND + 1);
  logic [WALK_CNT_W-1:0] walk_steps_r;
  logic t1_stay_r;  // a clean visit stayed in T1
  logic [2:0] walk_steps;
  assign walk_steps = (clean_stale_r || clean_short_r) ? 3'd0 :
                      3'(i_t1_clean && !t1_stay_r) + 3'(i_t1_clean && i_t1_advance) +
                      3'(clean_visit) + 3'(clean_left_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_stay_r <= 1'b0;
    end else begin
      t1_stay_r <= i_t1_clean && !i_t1_advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r != CLEAN_WALK) begin
      walk_steps_r <= '0;
    end else if (walk_steps_r < WALK_CNT_W'(WALK_BOUND)) begin
      walk_steps_r <= walk_steps_r + WALK_CNT_W'(walk_steps);
    end
  end

  a_walk_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == CLEAN_WALK |-> walk_steps_r < WALK_CNT_W'(WALK_BOUND))
  else $error("bzm_req_visit: walk past %0d counted cycles at set %0d", WALK_BOUND, walk_set_r);
  c_way_replaced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clean_visit && second && !same_known);

  // COVER POINTS
  c_scrub_set_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      scrub_done && scrub_count_r[SET_W-1:0] == '1);
  c_scrub_count_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) scrub_done && scrub_count_r == '1);
  c_clean_drain_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) state_r == CLEAN_DRAIN && !drain_empty);
  c_clean_entries_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CLEAN_ENTRIES && drain_entries_r != '0);
  c_clean_revisit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) clean_visit && second);
  c_clean_finish_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == CLEAN_FINISH && finish_writes_r != '0);

  // Reset is the event here, so this point has no disable clause. It is a sequence rather than
  // $past, whose first sample would be the random start value.
  c_reset_in_walk :
  cover property (@(posedge i_clk) i_rst_n && state_r != CLEAN_IDLE ##1 !i_rst_n);
`endif

endmodule
