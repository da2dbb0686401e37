// T2 decision: hit, merge, allocate, write, fence or replay, and the commands it issues.
module bzm_req_decide
  import bzm_pkg::*;
(
    input logic i_clk,   // assertions only
    input logic i_rst_n,

    // T2 OCCUPANT
    input  logic                    i_decide,        // T2 holds a request with current compares
    input  logic                    i_replay,
    input  replay_t                 i_t2,
    input  tag_entry_t [  WAYS-1:0] i_entries,
    input  logic       [  WAYS-1:0] i_hit,
    input  logic       [PLRU_W-1:0] i_plru,
    input  logic                    i_hold_allowed,
    output logic                    o_hold,

    // STATE OF THE OTHER UNITS
    input merge_mode_e                      i_merge_mode,
    input logic          [     EPOCH_W-1:0] i_epoch,
    input mshr_lookup_t                     i_mshr_t2,
    input logic          [ ENTRY_CNT_W-1:0] i_mshr_free_count,
    input logic          [     ENTRY_W-1:0] i_mshr_free_entry,
    input logic          [TARGET_CNT_W-1:0] i_target_free_count,
    input logic                             i_t2_order_block,
    input logic                             i_alloc_grant,
    input fence_result_t                    i_t2_fence_result,
    input logic                             i_t2_fwt_hit,
    input logic          [    WB_CNT_W-1:0] i_wb_free_count,
    input logic          [        WB_W-1:0] i_wb_free_idx,
    input logic                             i_handover_busy,  // a mask handover was issued last cycle

    // COMMANDS
    output logic                      o_dcmd_valid,
    output dcmd_t                     o_dcmd,
    output logic                      o_mshr_alloc_valid,
    output mshr_alloc_t               o_mshr_alloc,
    output logic                      o_mshr_merge_valid,
    output mshr_merge_t               o_mshr_merge,
    output rq_update_t                o_rq_update,
    output logic                      o_alloc_evt_valid,
    output logic        [GROUP_W-1:0] o_alloc_evt_group,
    output logic                      o_alloc_evt_reserved,
    output logic                      o_resv_drop,
    output logic                      o_t2_fence_valid,
    output fence_req_t                o_t2_fence,
    output logic                      o_wr_done_valid,
    output write_done_t               o_wr_done,
    output logic                      o_wb_alloc_valid,
    output wb_alloc_t                 o_wb_alloc,
    output tag_write_t                o_tag_write,
    output logic        [   WAYS-1:0] o_tag_write_ways,  // o_tag_write.way, one-hot when valid
    output logic        [   WAYS-1:0] o_tag_merge_ways,  // o_tag_write_ways without the valid gate
    output logic                      o_plru_valid,
    output logic        [ PLRU_W-1:0] o_plru_bits,
    output logic                      o_evt_merge,
    output logic                      o_evt_poison_drop
);

  typedef enum logic [3:0] {
    DO_NONE,
    DO_ERROR,  // answer with error, no other effect
    DO_FENCE,
    DO_REQUEUE,
    DO_READ_HIT,
    DO_MERGE,
    DO_ALLOC_READ,
    DO_WRITE_HIT,  // write-back write into valid sectors, full invalid ones validated
    DO_WRITE_TARGET,
    DO_ALLOC_WRITE,  // write-back partial write to invalid sectors, fetch and merge
    DO_FETCH_FIRST,  // fetch for a write that also touches a valid sector, then replay it
    DO_VALIDATE,  // write-back full-sector write into a new victim way, no fetch
    DO_THROUGH,  // write-through, streaming or uncached write
    DO_DROP  // named sectors leave the line, dirty ones through the write buffer
  } outcome_e;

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

  function automatic tag_entry_t select_entry(input tag_entry_t [WAYS-1:0] entries,
                                              input logic [WAYS-1:0] onehot);
    tag_entry_t result;
    result = '0;
    for (int w = 0; w < WAYS; w++) begin
      if (onehot[w]) begin
        result |= entries[w];
      end
    end
    return result;
  endfunction

  // REQUEST
  req_t                     req;
  logic                     is_read;
  logic                     is_write;
  logic                     is_fence;
  logic                     is_drop;
  logic       [  SET_W-1:0] set;
  logic       [SECTORS-1:0] need;
  logic       [SECTORS-1:0] full;
  logic                     allocating;  // write-back or write-through region
  logic                     reserved;

  // LINE STATE
  logic                     present;
  logic       [  WAY_W-1:0] hit_way;
  tag_entry_t               line;
  logic       [SECTORS-1:0] valid;
  logic       [SECTORS-1:0] dirty;
  logic       [SECTORS-1:0] poison;
  logic                     epoch_ok;
  logic       [SECTORS-1:0] fresh;  // may answer this read from the array
  logic       [SECTORS-1:0] missing;
  logic       [SECTORS-1:0] poisoned;
  scope_e                   entry_scope;
  logic       [SECTORS-1:0] entry_fresh;
  logic       [SECTORS-1:0] alloc_fetch;

  // VICTIM
  logic       [   WAYS-1:0] line_valid;
  logic                     victim_found;
  logic       [   WAYS-1:0] victim_onehot;
  logic       [  WAY_W-1:0] victim_way;
  tag_entry_t               victim;
  logic       [SECTORS-1:0] victim_dirty;
  logic                     victim_drop;
  logic                     way_ok;
  logic                     wb_ok;
  logic       [  WAY_W-1:0] alloc_way;
  logic       [   WAYS-1:0] alloc_ways;
  logic                     install;  // a new line takes the victim way

  // MERGE AND ADMISSION
  logic                     merge_cover;
  logic                     merge_add;
  logic                     merge_ok;
  logic       [SECTORS-1:0] add_fetch;
  logic                     entry_ok;
  logic                     target_ok;
  logic       [SECTORS-1:0] conflict;
  logic       [SECTORS-1:0] partial_invalid;
  logic       [SECTORS-1:0] poison_partial;  // poisoned sectors the write covers in part

  // DROP
  logic       [SECTORS-1:0] drop_write;  // named sectors written back
  logic       [SECTORS-1:0] drop_clear;  // named sectors that lose their copy

  // SUPERSEDING
  logic                     supersede;
  logic                     handover;
  logic       [SECTORS-1:0] supersede_fetch;
  logic       [SECTORS-1:0] supersede_copy;

  // OUTCOME
  outcome_e                 outcome;
  wake_t                    wake;
  logic                     short_of_entry;  // a read miss short only of an entry or a target slot
  logic                     go;

  assign req        = i_t2.req;
  assign is_read    = req.op == OP_READ && !req.bad;
  assign is_write   = req.op == OP_WRITE && !req.bad;
  assign is_fence   = (req.op == OP_ACQUIRE || req.op == OP_RELEASE) && !req.bad;
  assign is_drop    = req.op == OP_DROP && !req.bad;
  assign set        = line_set(req.line);
  assign need       = chunk_sectors(req.half, req.mask);
  assign full       = chunk_full_sectors(req.half, req.mask);
  assign allocating = req.policy == POLICY_WB || req.policy == POLICY_WT;
  assign reserved   = i_replay && i_t2.reserved;

  // LINE STATE
  assign present    = |i_hit;
  assign hit_way    = encode_way(i_hit);
  assign line       = select_entry(i_entries, i_hit);
  assign valid      = present ? line.valid : '0;
  assign dirty      = valid & line.dirty;
  assign poison     = valid & line.poison;
  assign epoch_ok   = line.epoch == i_epoch;

  always_comb begin
    if (req.policy == POLICY_UC) begin
      fresh = dirty;
    end else if (req.scope == SCOPE_DIE || (line.scope >= req.scope && epoch_ok)) begin
      fresh = valid;
    end else begin
      fresh = dirty;
    end
  end

  assign missing = need & ~fresh;
  assign poisoned = need & fresh & poison;

  // An entry on a fresh line keeps the line's wider scope, so its fill never narrows it.
  assign entry_scope = present && epoch_ok && line.scope > req.scope ? line.scope : req.scope;
  assign entry_fresh = entry_scope == SCOPE_DIE || (line.scope >= entry_scope && epoch_ok) ? valid : dirty;
  assign alloc_fetch = ~entry_fresh;

  // VICTIM
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      line_valid[w] = i_entries[w].line_valid;
    end
  end

  bzm_req_victim u_victim (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_check     (i_decide),
      .i_plru      (i_plru),
      .i_line_valid(line_valid),
      .i_pinned    (i_mshr_t2.pinned_ways),
      .o_found     (victim_found),
      .o_onehot    (victim_onehot),
      .i_touch_way (alloc_way),
      .o_touched   (o_plru_bits)
  );

  assign victim_way   = encode_way(victim_onehot);
  assign victim       = select_entry(i_entries, victim_onehot);
  assign victim_dirty = victim.line_valid ? victim.valid & victim.dirty & ~victim.poison : '0;
  assign victim_drop  = victim.line_valid && |(victim.valid & victim.dirty & victim.poison);
  assign way_ok       = present || victim_found;
  assign install      = !present;
  assign wb_ok        = present || victim_dirty == '0 || i_wb_free_count != '0;
  assign alloc_way    = present ? hit_way : victim_way;
  assign alloc_ways   = present ? i_hit : victim_onehot;

  // MERGE AND ADMISSION
  // A no-allocate entry answers from its fill buffer, so it must hold every needed
  // sector, and a sector dirty in the array is never taken from it or fetched for it.
  always_comb begin
    if (i_mshr_t2.merge_allocating) begin
      merge_cover = (missing & ~i_mshr_t2.merge_sectors) == '0;
      merge_add   = 1'b0;
    end else begin
      merge_cover = (need & ~i_mshr_t2.merge_sectors) == '0 && (need & dirty) == '0;
      merge_add   = !i_mshr_t2.merge_issued && (need & dirty) == '0;
    end
  end

  // Write-target bytes are only in the way until their fill completes, and a no-allocate
  // entry answers from data read before them. A read that needs such a sector therefore
  // never merges into a no-allocate entry, and it waits with the reads that do not merge.
  logic wt_needed;
  logic merge_fit;

  assign wt_needed = (need & i_mshr_t2.wt_sectors) != '0;
  assign merge_fit = i_mshr_t2.merge_valid && req.policy != POLICY_UC && (merge_cover || merge_add);
  assign merge_ok  = merge_fit && !(wt_needed && !i_mshr_t2.merge_allocating);
  assign add_fetch = merge_cover || i_mshr_t2.merge_allocating ? '0 : need & ~i_mshr_t2.merge_sectors;
  assign entry_ok = i_mshr_free_count != '0 && (reserved || i_alloc_grant);
  assign target_ok = i_target_free_count != '0;
  // A copy in an open no-allocate entry would be served to later merging reads, so a
  // write that changes the copied sector waits for that entry.
  assign conflict = need & (i_mshr_t2.fill_sectors | i_mshr_t2.read_sectors | i_mshr_t2.wt_sectors
                            | i_mshr_t2.copied_sectors);
  assign partial_invalid = need & ~valid & ~full;
  assign poison_partial = need & ~full & poison;

  // DROP
  assign drop_write = need & dirty & ~poison;
  assign drop_clear = need & valid;

  // SUPERSEDING
  // A new allocating entry takes over the array writes of the line's unfilled
  // allocating entry and fetches its sectors too. Every beat of the older entry is
  // in its fill buffer line, so the valid sectors it does not fetch are copied
  // there now and its walk never reads the array. Sectors with write targets are
  // copied as well, because their bytes are only in the array, and the new entry
  // takes the write-target mask so that its fill keeps them.
  assign supersede       = allocating && i_mshr_t2.writer_valid;
  assign handover        = supersede && i_mshr_t2.wt_sectors != '0;
  assign supersede_fetch = supersede ? i_mshr_t2.writer_fetch & ~dirty : '0;
  assign supersede_copy  = supersede ? (valid & ~i_mshr_t2.writer_fetch) | i_mshr_t2.wt_sectors : '0;

  // A started fill is superseded like any other, so the decision leaves it out.
  logic unused_started;
  assign unused_started = i_mshr_t2.writer_started;

  // WRITE TARGETS
  // A write joins the line's allocating entry only when that entry fetches every sector
  // the write touches and none of them is valid. Bytes written into a valid sector would
  // be seen at once, so a failed fill could no longer undo the write that it fails.
  logic wt_join_ok;

  assign wt_join_ok = i_mshr_t2.alloc_entry_valid && i_mshr_t2.writer_valid
                   && (need & ~i_mshr_t2.writer_fetch) == '0 && (need & valid) == '0
                   && (need & i_mshr_t2.read_sectors) == '0;

  // A write-back write that must fetch and also touches a valid sector lets a fill go
  // first, because its bytes in the valid sector would be seen before a fill that may fail.
  logic fetch_first;

  assign fetch_first = is_write && present && (need & valid) != '0;

  // DECISION
  always_comb begin
    outcome        = DO_NONE;
    wake           = '0;
    short_of_entry = 1'b0;

    if (req.bad) begin
      outcome = DO_ERROR;
    end else if (is_fence && !(req.op == OP_RELEASE && !i_replay && i_t2_order_block)) begin
      outcome = DO_FENCE;
      if (!i_t2_fence_result.accept) begin
        wake.kind = i_t2_fence_result.wake;
      end
    end else if (!i_replay && i_t2_order_block) begin
      outcome   = DO_REQUEUE;
      wake.kind = WAKE_ORDER;
    end else if (is_read) begin
      if (poisoned != '0) begin
        outcome = DO_ERROR;
      end else if (missing == '0) begin
        outcome = DO_READ_HIT;
      end else if (i_t2_fwt_hit) begin
        outcome = DO_ERROR;
      end else if (merge_ok) begin
        if (target_ok) begin
          outcome = DO_MERGE;
        end else begin
          outcome        = DO_REQUEUE;
          wake.kind      = WAKE_TARGET;
          short_of_entry = 1'b1;
        end
      end else if (wt_needed && (!allocating || merge_fit)) begin
        // A read that fetches from memory, or that was kept from a no-allocate entry,
        // waits for the entries that hold the write-target bytes.
        outcome    = DO_REQUEUE;
        wake.kind  = WAKE_NAMED;
        wake.entry = i_mshr_t2.line_entry;
      end else if (allocating && !way_ok) begin
        outcome    = DO_REQUEUE;
        wake.kind  = WAKE_NAMED;
        wake.entry = i_mshr_t2.pin_entry;
      end else if (allocating && !wb_ok) begin
        outcome   = DO_REQUEUE;
        wake.kind = WAKE_WB;
      end else if (!entry_ok) begin
        outcome        = DO_REQUEUE;
        wake.kind      = WAKE_ENTRY;
        short_of_entry = 1'b1;
      end else if (!target_ok) begin
        outcome        = DO_REQUEUE;
        wake.kind      = WAKE_TARGET;
        short_of_entry = 1'b1;
      end else begin
        outcome = DO_ALLOC_READ;
      end
    end else if (is_write) begin
      if (conflict != '0) begin
        if (req.policy == POLICY_WB && wt_join_ok) begin
          if (i_handover_busy) begin
            outcome   = DO_REQUEUE;
            wake.kind = WAKE_ORDER;
          end else if (target_ok) begin
            outcome = DO_WRITE_TARGET;
          end else begin
            outcome   = DO_REQUEUE;
            wake.kind = WAKE_TARGET;
          end
        end else begin
          outcome    = DO_REQUEUE;
          wake.kind  = WAKE_NAMED;
          wake.entry = i_mshr_t2.line_entry;
        end
      end else if (req.policy != POLICY_WB) begin
        if (i_wb_free_count != '0) begin
          outcome = DO_THROUGH;
        end else begin
          outcome   = DO_REQUEUE;
          wake.kind = WAKE_WB;
        end
      end else if (poison_partial != '0) begin
        outcome = DO_ERROR;
      end else if (present && partial_invalid == '0) begin
        outcome = DO_WRITE_HIT;
      end else if (present && i_mshr_t2.alloc_pending) begin
        outcome    = DO_REQUEUE;
        wake.kind  = WAKE_NAMED;
        wake.entry = i_mshr_t2.line_entry;
      end else if (!way_ok) begin
        outcome    = DO_REQUEUE;
        wake.kind  = WAKE_NAMED;
        wake.entry = i_mshr_t2.pin_entry;
      end else if (!wb_ok) begin
        outcome   = DO_REQUEUE;
        wake.kind = WAKE_WB;
      end else if (!present && (need & ~full) == '0) begin
        outcome = DO_VALIDATE;
      end else if (!entry_ok) begin
        outcome   = DO_REQUEUE;
        wake.kind = WAKE_ENTRY;
      end else if (!target_ok) begin
        outcome   = DO_REQUEUE;
        wake.kind = WAKE_TARGET;
      end else if (fetch_first) begin
        outcome    = DO_FETCH_FIRST;
        wake.kind  = WAKE_NAMED;
        wake.entry = i_mshr_free_entry;
      end else if (i_handover_busy) begin
        outcome   = DO_REQUEUE;
        wake.kind = WAKE_ORDER;
      end else begin
        outcome = DO_ALLOC_WRITE;
      end
    end else if (is_drop) begin
      // Every pending entry of the line is waited for, not only those of the named
      // sectors, because a no-allocate entry holds copies of sectors it does not
      // fetch and a later read could merge into it.
      if (i_mshr_t2.line_pending) begin
        outcome    = DO_REQUEUE;
        wake.kind  = WAKE_NAMED;
        wake.entry = i_mshr_t2.line_entry;
      end else if (i_wb_free_count == '0) begin
        outcome   = DO_REQUEUE;
        wake.kind = WAKE_WB;
      end else begin
        outcome = DO_DROP;
      end
    end
  end

  // A reserved replay is never held, because its reservation is dropped when it fails.
  assign o_hold = i_decide && short_of_entry && i_hold_allowed && !reserved;
  assign go     = i_decide && !o_hold;

  // COMMANDS
  // A hold comes only with a requeue, which issues no command, so the commands are
  // gated by i_decide alone to keep the late hold terms off them.
  always_comb begin
    o_dcmd_valid             = 1'b0;
    o_dcmd                   = '0;
    o_dcmd.kind              = DCMD_NONE;
    o_dcmd.set               = set;
    o_dcmd.way               = hit_way;
    o_dcmd.half              = req.half;
    o_dcmd.victim_wb         = i_wb_free_idx;
    o_dcmd.wdb               = req.wdb;
    o_dcmd.mask              = req.mask;
    o_dcmd.entry             = i_mshr_free_entry;
    o_dcmd.wb                = i_wb_free_idx;
    o_dcmd.rsp_op            = req.op == OP_DROP ? RSP_WRITE_ACK :
                               req.op[2] ? RSP_READ_DATA : rsp_op_e'(req.op[1:0]);
    o_dcmd.id                = req.id;
    o_dcmd.tag               = req.tag;

    o_mshr_alloc_valid       = 1'b0;
    o_mshr_alloc             = '0;
    o_mshr_alloc.line        = req.line;
    o_mshr_alloc.allocating  = allocating;
    o_mshr_alloc.way         = alloc_way;
    o_mshr_alloc.scope       = allocating ? entry_scope : req.scope;
    o_mshr_alloc.epoch       = i_epoch;
    o_mshr_alloc.closed      = req.policy == POLICY_UC || i_merge_mode == MODE_NO_MERGE;
    o_mshr_alloc.fetch       = allocating ? alloc_fetch | supersede_fetch : missing;
    o_mshr_alloc.copied      = allocating ? '0 : need & fresh;
    o_mshr_alloc.group       = id_group(req.id);
    o_mshr_alloc.supersede   = supersede;
    o_mshr_alloc.quiet       = fetch_first;
    o_mshr_alloc.wt_sectors  = is_write ? (fetch_first ? '0 : need)
                                        : (supersede ? i_mshr_t2.wt_sectors : '0);
    o_mshr_alloc.target.is_write = is_write;
    o_mshr_alloc.target.id   = req.id;
    o_mshr_alloc.target.tag  = req.tag;
    o_mshr_alloc.target.half = req.half;

    o_mshr_merge_valid       = 1'b0;
    o_mshr_merge             = '0;
    o_mshr_merge.entry       = i_mshr_t2.merge_entry;
    o_mshr_merge.target.id   = req.id;
    o_mshr_merge.target.tag  = req.tag;
    o_mshr_merge.target.half = req.half;

    o_wb_alloc_valid         = 1'b0;
    o_wb_alloc               = '0;
    o_wb_alloc.evict         = 1'b1;
    o_wb_alloc.line          = {victim.tag, set};
    o_wb_alloc.scope         = victim.scope;
    o_wb_alloc.id            = req.id;
    o_wb_alloc.sectors       = victim_dirty;

    o_wr_done_valid          = 1'b0;
    o_wr_done.id             = req.id;
    o_wr_done.colour         = req.colour;
    o_wr_done.error          = 1'b0;

    o_tag_write              = '0;
    o_tag_write.way          = alloc_way;
    o_tag_write.set          = set;
    o_tag_write_ways         = alloc_ways;

    o_plru_valid             = 1'b0;
    o_t2_fence_valid         = 1'b0;
    o_evt_merge              = 1'b0;
    o_evt_poison_drop        = 1'b0;

    if (i_decide) begin
      unique case (outcome)
        DO_ERROR: begin
          o_dcmd_valid     = 1'b1;
          o_dcmd.kind      = DCMD_RESP;
          o_dcmd.rsp       = 1'b1;
          o_dcmd.rsp_error = 1'b1;
          o_dcmd.free_wdb  = is_write;
          o_wr_done_valid  = is_write;
        end

        DO_FENCE: begin
          o_t2_fence_valid = 1'b1;
        end

        DO_READ_HIT: begin
          o_dcmd_valid = 1'b1;
          o_dcmd.kind  = DCMD_READ;
          o_dcmd.rsp   = 1'b1;
          o_plru_valid = 1'b1;
        end

        DO_MERGE: begin
          o_mshr_merge_valid     = 1'b1;
          o_mshr_merge.add_fetch = add_fetch;
          o_evt_merge            = 1'b1;
        end

        DO_ALLOC_READ: begin
          o_mshr_alloc_valid = 1'b1;
          if (allocating) begin
            o_plru_valid = 1'b1;
            if (supersede_copy != '0) begin
              o_dcmd_valid        = 1'b1;
              o_dcmd.kind         = DCMD_NA_COPY;
              o_dcmd.entry        = i_mshr_t2.writer_entry;
              o_dcmd.copy_sectors = supersede_copy;
              o_dcmd.wt_handover  = handover;
              o_dcmd.wt_heir      = i_mshr_free_entry;
            end
            if (install) begin
              o_tag_write.valid           = 1'b1;
              o_tag_write.data.line_valid = 1'b1;
              o_tag_write.data.tag        = line_tag(req.line);
              o_tag_write.mask            = '1;
              o_evt_poison_drop           = victim_drop;
              if (victim_dirty != '0) begin
                o_dcmd_valid          = 1'b1;
                o_dcmd.way            = victim_way;
                o_dcmd.victim         = 1'b1;
                o_dcmd.victim_sectors = victim_dirty;
                o_wb_alloc_valid      = 1'b1;
              end
            end
          end else if ((need & fresh) != '0) begin
            o_dcmd_valid        = 1'b1;
            o_dcmd.kind         = DCMD_NA_COPY;
            o_dcmd.copy_sectors = need & fresh;
          end
        end

        DO_WRITE_HIT: begin
          o_dcmd_valid            = 1'b1;
          o_dcmd.kind             = DCMD_WRITE;
          o_dcmd.array_write      = 1'b1;
          o_dcmd.free_wdb         = 1'b1;
          o_dcmd.rsp              = 1'b1;
          o_wr_done_valid         = 1'b1;
          o_plru_valid            = 1'b1;
          o_tag_write.valid       = 1'b1;
          o_tag_write.data.valid  = need;
          o_tag_write.mask.valid  = need;
          o_tag_write.data.dirty  = need;
          o_tag_write.mask.dirty  = need;
          o_tag_write.mask.poison = full;
        end

        DO_WRITE_TARGET: begin
          o_dcmd_valid                 = 1'b1;
          o_dcmd.kind                  = DCMD_WRITE;
          o_dcmd.way                   = i_mshr_t2.alloc_way;
          o_dcmd.array_write           = 1'b1;
          o_dcmd.wt                    = 1'b1;
          o_dcmd.entry                 = i_mshr_t2.alloc_entry;
          o_dcmd.free_wdb              = 1'b1;
          o_mshr_merge_valid           = 1'b1;
          o_mshr_merge.entry           = i_mshr_t2.alloc_entry;
          o_mshr_merge.target.is_write = 1'b1;
          o_mshr_merge.wt_sectors      = need;
          o_wr_done_valid              = 1'b1;
          o_evt_merge                  = 1'b1;
        end

        DO_ALLOC_WRITE: begin
          o_mshr_alloc_valid           = 1'b1;
          o_dcmd_valid                 = 1'b1;
          o_dcmd.kind                  = DCMD_WRITE;
          o_dcmd.way                   = alloc_way;
          o_dcmd.array_write           = 1'b1;
          o_dcmd.wt                    = 1'b1;
          o_dcmd.free_wdb              = 1'b1;
          o_wr_done_valid              = 1'b1;
          o_plru_valid                 = 1'b1;
          o_tag_write.valid            = 1'b1;
          if (install) begin
            o_tag_write.data.line_valid = 1'b1;
            o_tag_write.data.tag        = line_tag(req.line);
            o_tag_write.mask            = '1;
            o_evt_poison_drop           = victim_drop;
            if (victim_dirty != '0) begin
              o_dcmd.victim         = 1'b1;
              o_dcmd.victim_sectors = victim_dirty;
              o_wb_alloc_valid      = 1'b1;
            end
          end
        end

        // The write keeps its data slot and comes back once the line holds every
        // sector it touches, so its bytes are written in one T2 pass.
        DO_FETCH_FIRST: begin
          o_mshr_alloc_valid = 1'b1;
          o_plru_valid       = 1'b1;
        end

        DO_VALIDATE: begin
          o_dcmd_valid                = 1'b1;
          o_dcmd.kind                 = DCMD_WRITE;
          o_dcmd.way                  = victim_way;
          o_dcmd.array_write          = 1'b1;
          o_dcmd.free_wdb             = 1'b1;
          o_dcmd.rsp                  = 1'b1;
          o_wr_done_valid             = 1'b1;
          o_plru_valid                = 1'b1;
          o_evt_poison_drop           = victim_drop;
          o_tag_write.valid           = 1'b1;
          o_tag_write.data.line_valid = 1'b1;
          o_tag_write.data.tag        = line_tag(req.line);
          o_tag_write.data.valid      = need;
          o_tag_write.data.dirty      = need;
          o_tag_write.data.epoch      = i_epoch;
          o_tag_write.mask            = '1;
          if (victim_dirty != '0) begin
            o_dcmd.victim         = 1'b1;
            o_dcmd.victim_sectors = victim_dirty;
            o_wb_alloc_valid      = 1'b1;
          end
        end

        DO_THROUGH: begin
          o_dcmd_valid            = 1'b1;
          o_dcmd.kind             = DCMD_WRITE;
          o_dcmd.array_write      = (need & valid) != '0;
          o_dcmd.to_wb            = 1'b1;
          o_dcmd.free_wdb         = 1'b1;
          o_dcmd.rsp              = 1'b1;
          o_wb_alloc_valid        = 1'b1;
          o_wb_alloc.evict        = 1'b0;
          o_wb_alloc.line         = req.line;
          o_wb_alloc.scope        = req.scope;
          o_wb_alloc.colour       = req.colour;
          o_wb_alloc.sectors      = need;
          o_plru_valid            = present;
          o_tag_write.valid       = (full & poison) != '0;
          o_tag_write.mask.poison = full & poison;
        end

        DO_DROP: begin
          o_wb_alloc_valid   = 1'b1;
          o_wb_alloc.evict   = 1'b0;
          o_wb_alloc.drop    = 1'b1;
          o_wb_alloc.line    = req.line;
          o_wb_alloc.scope   = present ? line.scope : req.scope;
          o_wb_alloc.tag     = req.tag;
          o_wb_alloc.colour  = req.colour;
          o_wb_alloc.sectors = drop_write;
          o_evt_poison_drop  = (need & dirty & poison) != '0;
          if (drop_write != '0) begin
            o_dcmd_valid          = 1'b1;
            o_dcmd.victim         = 1'b1;
            o_dcmd.victim_sectors = drop_write;
          end
          // The line keeps its way and line-valid bit, because a lookup already past T1
          // took its hit from that bit and only sees sector bits forwarded.
          if (drop_clear != '0) begin
            o_tag_write.valid       = 1'b1;
            o_tag_write.mask.valid  = drop_clear;
            o_tag_write.mask.dirty  = drop_clear;
            o_tag_write.mask.poison = drop_clear;
          end
        end

        default: begin
        end
      endcase
    end
    if (!o_tag_write.valid) begin
      o_tag_write_ways = '0;
    end
  end

  // The T1 to T2 merge takes the way before the valid gate to keep the late valid
  // off its enables. Without a write the mask is zero, so the merge is unchanged.
  assign o_tag_merge_ways = alloc_ways;


  // FENCE
  assign o_t2_fence.op     = req.op;
  assign o_t2_fence.scope  = req.scope;
  assign o_t2_fence.id     = req.id;
  assign o_t2_fence.tag    = req.tag;
  assign o_t2_fence.colour = req.colour;
  assign o_t2_fence.wait_all = req.wait_all;

  // REPLAY QUEUE AND ADMISSION
  always_comb begin
    o_rq_update = '0;
    o_rq_update.replay = i_replay;
    o_rq_update.slot = i_t2.slot;
    o_rq_update.req = req;
    o_rq_update.wake = wake;
    o_rq_update.requeue = outcome == DO_REQUEUE || outcome == DO_FETCH_FIRST
                       || (outcome == DO_FENCE && !i_t2_fence_result.accept);
    o_rq_update.valid = go && (i_replay || o_rq_update.requeue);
  end

  assign o_alloc_evt_valid    = o_mshr_alloc_valid;
  assign o_alloc_evt_group    = id_group(req.id);
  assign o_alloc_evt_reserved = reserved;
  assign o_resv_drop          = go && reserved && !o_mshr_alloc_valid;

  // Any pending entry on the line is seen through the finer fields above.
  logic unused_fields;
  assign unused_fields = ^{i_mshr_t2.line_pending, line.line_valid, line.tag, victim.epoch};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decide |-> $onehot0(i_hit))
  else $error("bzm_req_decide: line present in two ways");
  a_mask_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_tag_write.valid |-> o_tag_write.mask == '0)
  else $error("bzm_req_decide: tag write mask without a write");
  a_alloc_or_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_mshr_alloc_valid && o_mshr_merge_valid))
  else $error("bzm_req_decide: allocate and merge in one cycle");
  a_hold_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hold |-> !o_dcmd_valid && !o_mshr_alloc_valid && !o_mshr_merge_valid && !o_rq_update.valid &&
    !o_t2_fence_valid && !o_wb_alloc_valid && !o_tag_write.valid && !o_plru_valid)
  else $error("bzm_req_decide: commands issued while T2 holds");
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_alloc_valid |-> i_mshr_free_count != '0 && i_target_free_count != '0)
  else $error("bzm_req_decide: allocation without a free entry and target slot");
  a_merge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_merge_valid |-> i_target_free_count != '0)
  else $error("bzm_req_decide: merge without a free target slot");
  a_wb_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wb_alloc_valid |-> i_wb_free_count != '0)
  else $error("bzm_req_decide: write buffer allocation without a free entry");
  a_victim_unpinned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tag_write.valid && o_tag_write.mask.line_valid |-> !i_mshr_t2.pinned_ways[o_tag_write.way])
  else $error("bzm_req_decide: pinned way %0d chosen as victim", o_tag_write.way);
  a_tag_write_ways :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tag_write.valid |-> o_tag_write_ways == WAYS'(1) << o_tag_write.way)
  else $error("bzm_req_decide: tag write way and its one-hot form disagree");
  a_supersede_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_alloc_valid && o_mshr_alloc.supersede |-> present && !o_dcmd.victim)
  else $error("bzm_req_decide: superseding allocation on a line that is not present");
  a_supersede_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_alloc_valid && o_mshr_alloc.supersede |-> !o_mshr_alloc.target.is_write)
  else $error("bzm_req_decide: a write allocation supersedes, with no copy for the older entry");
  a_supersede_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_alloc_valid && o_mshr_alloc.supersede &&
    ((valid & ~i_mshr_t2.writer_fetch) | i_mshr_t2.wt_sectors) != '0 |->
    o_dcmd_valid && o_dcmd.kind == DCMD_NA_COPY && o_dcmd.entry == i_mshr_t2.writer_entry &&
    (((valid & ~i_mshr_t2.writer_fetch) | i_mshr_t2.wt_sectors) & ~o_dcmd.copy_sectors) == '0)
  else $error("bzm_req_decide: the older entry's fill buffer line misses a sector it answers from");
  a_supersede_takes_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_alloc_valid && o_mshr_alloc.supersede |->
    (i_mshr_t2.writer_fetch & ~dirty & ~o_mshr_alloc.fetch) == '0 &&
    (i_mshr_t2.wt_sectors & ~o_mshr_alloc.wt_sectors) == '0 &&
    (i_mshr_t2.wt_sectors == '0 || o_dcmd.wt_handover && o_dcmd.wt_heir == i_mshr_free_entry))
  else $error("bzm_req_decide: superseding entry does not take over the older fetch or write targets");
  a_no_allocate_past_write_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_alloc_valid && !o_mshr_alloc.allocating |-> (o_mshr_alloc.fetch & i_mshr_t2.wt_sectors) == '0)
  else $error("bzm_req_decide: no-allocate read fetches a sector with pending write-target bytes");
  a_handover_no_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide && i_handover_busy |-> !(o_dcmd_valid && o_dcmd.wt))
  else $error("bzm_req_decide: write target in the cycle after a mask handover");
  a_drop_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide && outcome == DO_DROP |->
    !o_mshr_alloc_valid && !o_mshr_merge_valid && !o_wr_done_valid && !o_dcmd.rsp &&
    o_wb_alloc_valid && o_wb_alloc.drop && !i_mshr_t2.line_pending &&
    !(present && i_mshr_t2.pinned_ways[hit_way]))
  else $error("bzm_req_decide: drop taken past a pending entry of its line or with other commands");
  a_drop_writes_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide && outcome == DO_DROP |->
    (o_wb_alloc.sectors == (need & dirty & ~poison)) &&
    (o_wb_alloc.sectors == '0 || o_dcmd_valid && o_dcmd.victim && o_dcmd.way == hit_way &&
     o_dcmd.victim_sectors == o_wb_alloc.sectors))
  else $error("bzm_req_decide: drop write-back does not hold the named dirty sectors");
  a_drop_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide && outcome == DO_DROP && (need & valid) != '0 |->
    o_tag_write.valid && o_tag_write.way == hit_way && o_tag_write.data.valid == '0 &&
    o_tag_write.mask.valid == (need & valid) && o_tag_write.mask.dirty == (need & valid))
  else $error("bzm_req_decide: drop leaves a named sector valid");
  a_drop_keeps_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide && outcome == DO_DROP |-> !o_tag_write.mask.line_valid && o_tag_write.mask.tag == '0)
  else $error("bzm_req_decide: drop changes the line-valid bit or the tag of its way");
  a_open_entry_is_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide && i_mshr_t2.alloc_entry_valid && i_mshr_t2.writer_valid |->
    i_mshr_t2.writer_entry == i_mshr_t2.alloc_entry)
  else $error("bzm_req_decide: the open allocating entry of the line is not its writer");
  a_write_target_unseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_merge_valid && o_mshr_merge.target.is_write |->
    (need & valid) == '0 && (need & ~i_mshr_t2.writer_fetch) == '0)
  else $error("bzm_req_decide: write target touches a valid sector or one its entry does not fetch");
  a_poisoned_write_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide && is_write && req.policy == POLICY_WB && poison_partial != '0 && conflict == '0 &&
    !(!i_replay && i_t2_order_block) |->
    o_dcmd_valid && o_dcmd.kind == DCMD_RESP && o_dcmd.rsp_error && !o_dcmd.array_write &&
    !o_tag_write.valid && !o_mshr_alloc_valid && !o_mshr_merge_valid && !o_wb_alloc_valid)
  else $error("bzm_req_decide: partial write into a poisoned sector takes effect");
  a_error_write_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide && outcome == DO_ERROR && is_write |-> o_dcmd.free_wdb && o_wr_done_valid)
  else $error("bzm_req_decide: write answered with error keeps its data slot or its count");
  a_fetch_first_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_alloc_valid && o_mshr_alloc.quiet |->
    present && !o_mshr_alloc.supersede && o_mshr_alloc.wt_sectors == '0 && !o_dcmd_valid &&
    !o_wr_done_valid && !o_tag_write.valid && o_rq_update.requeue && o_rq_update.wake.kind == WAKE_NAMED)
  else $error("bzm_req_decide: fetch ahead of a write carries bytes or answers it");
  a_write_bytes_unseen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decide && is_write && o_dcmd_valid && o_dcmd.kind == DCMD_WRITE && o_dcmd.wt |->
    (need & valid) == '0)
  else $error("bzm_req_decide: write waiting for a fill writes into a valid sector");
  a_fetch_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_alloc_valid |-> o_mshr_alloc.fetch != '0)
  else $error("bzm_req_decide: allocation with nothing to fetch");

  // COVER POINTS
  c_read_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) go && outcome == DO_READ_HIT);
  c_hit_under_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && outcome == DO_READ_HIT && i_mshr_free_count != ENTRY_CNT_W'(ENTRIES));
  c_uncached_dirty_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && outcome == DO_READ_HIT && req.policy == POLICY_UC);
  c_alloc_born_closed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mshr_alloc_valid && i_merge_mode == MODE_NO_MERGE && i_mshr_t2.line_pending);
  c_read_merge :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) go && outcome == DO_MERGE);
  c_read_alloc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && outcome == DO_ALLOC_READ && allocating);
  c_read_no_alloc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && outcome == DO_ALLOC_READ && !allocating);
  c_write_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) go && outcome == DO_WRITE_HIT);
  c_write_validate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) go && outcome == DO_VALIDATE);
  c_write_fetch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) go && outcome == DO_ALLOC_WRITE);
  c_write_fetch_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) go && outcome == DO_FETCH_FIRST);
  c_write_through :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) go && outcome == DO_THROUGH);
  c_write_through_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && outcome == DO_THROUGH && (need & valid) != '0);
  c_no_alloc_copies :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mshr_alloc_valid && o_mshr_alloc.copied != '0);
  c_dirty_eviction :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wb_alloc_valid && o_tag_write.valid && o_tag_write.mask.line_valid);
  c_poison_cleared :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && outcome == DO_WRITE_HIT && (full & poison) != '0);
  c_poison_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_poison_drop);
  c_bad_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) go && outcome == DO_ERROR && req.bad);
  c_poisoned_partial_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && outcome == DO_ERROR && is_write && poison_partial != '0);
  c_poisoned_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && outcome == DO_ERROR && !req.bad && poisoned != '0);
  c_failed_write_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && outcome == DO_ERROR && !req.bad && poisoned == '0 && i_t2_fwt_hit);
  c_group_line_order :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && outcome == DO_REQUEUE && wake.kind == WAKE_ORDER);
  c_miss_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_hold);
  c_miss_set_pinned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && outcome == DO_REQUEUE && wake.kind == WAKE_NAMED && !present
      && i_mshr_t2.pinned_ways == '1);
  c_miss_waits_target :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && outcome == DO_REQUEUE && wake.kind == WAKE_TARGET && i_mshr_free_count != '0);
  c_write_joins_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && outcome == DO_WRITE_TARGET && (need & ~full) != '0);
  c_drop_dirty :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && outcome == DO_DROP && (need & dirty & ~poison) != '0);
  c_drop_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && outcome == DO_DROP && (need & valid) != '0 && (need & dirty) == '0);
  c_drop_absent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decide && outcome == DO_DROP && !present);
  c_drop_last_sector :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && outcome == DO_DROP && present && valid != '0 && (valid & ~need) == '0);
  c_drop_poison :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && outcome == DO_DROP && (need & dirty & poison) != '0);
  c_drop_waits_entry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && is_drop && outcome == DO_REQUEUE && wake.kind == WAKE_NAMED);
  c_write_waits_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && is_write && conflict != '0 && outcome == DO_REQUEUE && wake.kind == WAKE_NAMED);
  c_write_waits_valid_sector :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_decide && is_write && req.policy == POLICY_WB && conflict != '0 && (need & valid) != '0
      && i_mshr_t2.alloc_entry_valid && outcome == DO_REQUEUE);

  // READS AND WRITE TARGETS
  a_no_allocate_merge_past_write_targets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mshr_merge_valid && !o_mshr_merge.target.is_write && !i_mshr_t2.merge_allocating |->
    (need & i_mshr_t2.wt_sectors) == '0)
  else $error("bzm_req_decide: read merges into a no-allocate entry past pending write-target bytes");
  c_read_kept_from_no_allocate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && is_read && merge_fit && !i_mshr_t2.merge_allocating && outcome == DO_REQUEUE
      && wake.kind == WAKE_NAMED);
  c_allocating_read_kept_from_no_allocate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      go && is_read && allocating && merge_fit && !i_mshr_t2.merge_allocating
      && outcome == DO_REQUEUE && wake.kind == WAKE_NAMED);
`endif

endmodule
