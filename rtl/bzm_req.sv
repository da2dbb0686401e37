// Request front end and the two-stage tag pipeline.
module bzm_req
  import bzm_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_req_valid,
    output logic                             o_req_ready,
    input  logic          [             2:0] i_req_op,
    input  logic          [             1:0] i_req_scope,
    input  logic          [      ADDR_W-1:0] i_req_addr,
    input  logic          [      MASK_W-1:0] i_req_mask,
    input  logic          [  CHUNK_BITS-1:0] i_req_data,
    input  logic          [    REQ_ID_W-1:0] i_req_id,
    input  logic          [   TXN_TAG_W-1:0] i_req_tag,
    input  region_t       [     REGIONS-1:0] i_regions,
    input  policy_e                          i_default_policy,
    input  merge_mode_e                      i_merge_mode,
    output logic                             o_wdb_wr_valid,
    output wdb_write_t                       o_wdb_wr,
    input  logic                             i_wdb_free_valid,
    input  logic          [       WDB_W-1:0] i_wdb_free_idx,
    output logic                             o_dcmd_valid,
    output dcmd_t                            o_dcmd,
    input  logic          [ DCMD_ROOM_W-1:0] i_dcmd_room,
    output lookup_t                          o_lookup,
    input  mshr_lookup_t                     i_mshr_t2,
    input  logic          [ ENTRY_CNT_W-1:0] i_mshr_free_count,
    input  logic          [     ENTRY_W-1:0] i_mshr_free_entry,
    input  logic          [TARGET_CNT_W-1:0] i_target_free_count,
    output logic                             o_mshr_alloc_valid,
    output mshr_alloc_t                      o_mshr_alloc,
    output logic                             o_mshr_merge_valid,
    output mshr_merge_t                      o_mshr_merge,
    input  logic                             i_tag_fill_valid,
    input  tag_fill_t                        i_tag_fill,
    input  logic                             i_replay_valid,
    input  replay_t                          i_replay,
    output logic                             o_replay_ready,
    input  logic          [    RQ_CNT_W-1:0] i_rq_free,
    input  logic                             i_t2_order_block,
    output rq_update_t                       o_rq_update,
    input  logic                             i_alloc_grant,
    input  logic                             i_entry_waiters,
    output logic                             o_alloc_evt_valid,
    output logic          [     GROUP_W-1:0] o_alloc_evt_group,
    output logic                             o_alloc_evt_reserved,
    output logic                             o_resv_drop,
    output logic                             o_wr_accept_valid,
    output logic          [    REQ_ID_W-1:0] o_wr_accept_id,
    output logic                             o_rel_accept_valid,
    output logic          [    REQ_ID_W-1:0] o_rel_accept_id,
    input  colour_t       [  REQUESTERS-1:0] i_colours,
    input  logic          [  REQUESTERS-1:0] i_rel_room,
    input  logic          [             2:0] i_ack_free,
    input  logic          [             2:0] i_unfilled_zero,
    output logic                             o_t2_fence_valid,
    output fence_req_t                       o_t2_fence,
    input  fence_result_t                    i_t2_fence_result,
    output logic                             o_wr_done_valid,
    output write_done_t                      o_wr_done,
    input  logic          [     EPOCH_W-1:0] i_epoch,
    output logic                             o_scrub_ok,
    input  logic                             i_region_commit,
    input  logic          [    REGION_W-1:0] i_region_commit_index,
    output logic                             o_clean_busy,
    input  logic                             i_freed_valid,
    input  logic          [     ENTRY_W-1:0] i_freed,
    input  logic                             i_b_valid,
    input  logic          [        WB_W-1:0] i_b_idx,
    input  logic                             i_t2_fwt_hit,
    input  logic          [    WB_CNT_W-1:0] i_wb_free_count,
    input  logic          [        WB_W-1:0] i_wb_free_idx,
    output logic                             o_wb_alloc_valid,
    output wb_alloc_t                        o_wb_alloc,
    output logic                             o_evt_merge,
    output logic                             o_evt_poison_drop
);

  localparam int unsigned FENCE_PLACES = 3;  // replay queue places kept for acquires

  // PIPELINE STATE
  logic                              t1_valid_r;
  logic                              t1_replay_r;
  replay_t                           t1_r;
  logic                              t2_valid_r;
  logic                              t2_replay_r;
  replay_t                           t2_r;
  tag_entry_t      [       WAYS-1:0] t2_entries_r;
  logic            [       WAYS-1:0] t2_hit_r;
  logic            [     PLRU_W-1:0] t2_plru_r;
  logic                              t2_fresh_r;  // the last lookup was for the T2 occupant
  logic            [            3:0] hold_count_r;
  logic                              t1_visit_r;
  visit_t                            t1_visit_info_r;
  logic                              t2_visit_r;
  logic                              t2_visit_clean_r;
  logic            [      SET_W-1:0] t2_visit_set_r;

  // CONTROL
  logic                              walk_done;
  logic                              walk_valid;
  logic            [      SET_W-1:0] walk_set;
  logic                              tags_hold;
  logic                              early_hold;
  logic                              decide;
  logic                              late_hold;
  logic                              advance;
  logic                              hold_allowed;
  logic                              fence_waiting;
  logic                              open;
  logic                              command_room;
  logic                              port_room;
  logic                              fence_room;
  logic                              ack_room;
  logic                              acquire_clear;
  logic                              stages_quiet;
  logic                              acquire_sure;
  logic                              acquire_drain;
  logic                              scrub_ok;
  logic            [            2:0] fences_ahead;
  logic            [   RQ_CNT_W-1:0] upstream_in_flight;
  logic            [DCMD_ROOM_W-1:0] in_flight;

  // PORT STAGE
  logic                              port_valid;
  logic                              port_ready;
  req_t                              port_req;
  logic            [ CHUNK_BITS-1:0] port_data;
  logic                              port_write_accept;

  // S0
  logic                              s0_valid;
  logic                              s0_replay;
  replay_t                           s0;
  logic                              s0_visit;
  visit_t                            s0_visit_info;
  logic            [      SET_W-1:0] s0_set;

  // SET VISITS
  logic                              visit_valid;
  logic                              visit_hold;
  visit_t                            visit;
  logic                              visit_take;
  logic                              drain_gen;
  tag_ways_write_t                   visit_write;
  logic                              visit_dcmd_valid;
  dcmd_t                             visit_dcmd;
  logic                              visit_wb_alloc_valid;
  wb_alloc_t                         visit_wb_alloc;
  logic                              visit_poison_drop;
  logic                              request_decide;
  logic                              decide_dcmd_valid;
  dcmd_t                             decide_dcmd;
  logic                              decide_wb_alloc_valid;
  wb_alloc_t                         decide_wb_alloc;
  logic                              decide_poison_drop;
  logic                              visit_t1_advance;
  logic                              handover_busy_r;
  logic                              visit_t1_clean;
  logic                              visit_decide;
  logic                              write_accept;
  logic                              write_done;
  logic                              write_target_valid;
  logic            [    ENTRY_W-1:0] write_target_entry;
  logic                              request_evict;

  // T1
  tag_entry_t      [       WAYS-1:0] t1_entries;
  logic            [      SET_W-1:0] t1_set;
  logic            [       WAYS-1:0] t1_match;
  logic            [    SECTORS-1:0] t1_need;
  logic                              t1_covered;
  logic                              t1_same_kind;
  logic            [     PLRU_W-1:0] t1_plru;
  tag_entry_t      [       WAYS-1:0] t2_entries_nxt;
  logic            [       WAYS-1:0] t2_hit_nxt;

  // T2 UPDATES
  tag_write_t                        decide_write;
  tag_ways_write_t                   decide_write_ways;
  logic            [       WAYS-1:0] decide_write_onehot;
  logic            [       WAYS-1:0] merge_ways;
  tag_ways_write_t                   t2_write;
  tag_write_t                        fill_write;
  logic                              plru_valid;
  logic            [     PLRU_W-1:0] plru_bits;
  logic                              t2_allocated;

  // LOOKUP
  logic                              lookup_valid;
  req_t                              lookup_req;

  function automatic logic stage_fence(input logic [2:0] op, input logic bad);
    return (op == OP_ACQUIRE || op == OP_RELEASE) && !bad;
  endfunction

  function automatic logic stage_access(input logic [2:0] op);
    return op == OP_READ || op == OP_WRITE;
  endfunction

  function automatic tag_entry_t apply_write(input tag_entry_t entry, input tag_entry_t data,
                                             input tag_entry_t mask);
    return tag_entry_t'((entry & ~mask) | (data & mask));
  endfunction

  // HOLD AND ADVANCE
  // A decision to hold comes late in T2, after this cycle's lookup has gone out for
  // the request behind. The next cycle therefore only repeats the lookup for the
  // held request and re-reads the tags of the request behind (a refresh cycle).
  assign early_hold     = t2_valid_r && (!t2_fresh_r || tags_hold);
  assign decide         = t2_valid_r && t2_fresh_r && !tags_hold;
  assign request_decide = decide && !t2_visit_r;
  assign advance        = !t2_valid_r || (!early_hold && !late_hold);

  assign t1_set         = line_set(t1_r.req.line);
  assign t1_need        = chunk_sectors(t1_r.req.half, t1_r.req.mask);

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      t1_match[w] = t1_entries[w].line_valid && t1_entries[w].tag == line_tag(t1_r.req.line);
    end
    t1_covered = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (t1_match[w] && (t1_need & ~t1_entries[w].valid) == '0) begin
        t1_covered = 1'b1;
      end
    end
  end

  // A miss holds only for a request behind it that is a read miss of the same kind.
  assign t1_same_kind = t1_valid_r && !t1_visit_r && t1_r.req.op == OP_READ && !t1_r.req.bad && !t1_covered &&
                        ((t1_r.req.policy == POLICY_WB || t1_r.req.policy == POLICY_WT) ==
                         (t2_r.req.policy == POLICY_WB || t2_r.req.policy == POLICY_WT));
  assign hold_allowed = hold_count_r < 4'(HOLD_CYCLES) && !i_entry_waiters && t1_same_kind && !fence_waiting;

  // S0 ROOM
  assign upstream_in_flight = RQ_CNT_W'(t1_valid_r && !t1_replay_r && !t1_visit_r) +
                              RQ_CNT_W'(t2_valid_r && !t2_replay_r && !t2_visit_r);
  assign in_flight = DCMD_ROOM_W'(t1_valid_r) + DCMD_ROOM_W'(t2_valid_r);
  // Other requests leave FENCE_PLACES places free for acquires, one for each of S0, T1
  // and T2. An acquire needs its place only if T2 sends it back, and without the reserve
  // it could wait behind writes that wait in the queue for Bs.
  assign fence_room = i_rq_free > upstream_in_flight;
  assign port_room = i_rq_free > upstream_in_flight + RQ_CNT_W'(FENCE_PLACES);
  // Every fence in T1 and T2 may still push an acknowledgment ahead of an acquire in S0.
  assign fences_ahead = 3'(t1_valid_r && !t1_visit_r && stage_fence(t1_r.req.op, t1_r.req.bad)) +
                        3'(t2_valid_r && !t2_visit_r && stage_fence(t2_r.req.op, t2_r.req.bad));
  assign ack_room = i_ack_free > fences_ahead;

  // S0 takes nothing while a visit is in T1, so no request is in T1 when a visit
  // writes its tags in T2. Requests further behind see that write through the tag
  // array's own forwarding, and the T1 to T2 merge carries no visit term.
  assign open = walk_done && !early_hold && !(t1_valid_r && t1_visit_r);
  assign command_room = i_dcmd_room > in_flight;

  // ACQUIRE ADMISSION
  // An acquire whose wait is empty now stays empty up to its T2 decision while no read
  // or write is in T1 or T2, because only those allocate entries, and the engine counts
  // an allocation from the cycle after it. T2 then takes the acquire with an
  // acknowledgment, so it needs no replay queue place.
  assign stages_quiet  = !(t1_valid_r && !t1_visit_r && stage_access(t1_r.req.op))
                      && !(t2_valid_r && !t2_visit_r && stage_access(t2_r.req.op));
  assign acquire_sure  = acquire_clear && stages_quiet;
  assign acquire_drain = port_valid && acquire_clear && !fence_room && i_ack_free != '0;

  bzm_req_port u_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (i_req_valid),
      .o_req_ready     (o_req_ready),
      .i_req_op        (i_req_op),
      .i_req_scope     (i_req_scope),
      .i_req_addr      (i_req_addr),
      .i_req_mask      (i_req_mask),
      .i_req_data      (i_req_data),
      .i_req_id        (i_req_id),
      .i_req_tag       (i_req_tag),
      .i_regions       (i_regions),
      .i_default_policy(i_default_policy),
      .i_merge_mode    (i_merge_mode),
      .i_unfilled_zero (i_unfilled_zero),
      .i_scrub_ok      (scrub_ok),
      .i_drain_gen     (drain_gen),
      .i_walk_done     (walk_done),
      .o_write_accept  (port_write_accept),
      .o_valid         (port_valid),
      .i_ready         (port_ready),
      .o_req           (port_req),
      .o_data          (port_data),
      .o_clear         (acquire_clear)
  );

  bzm_req_front u_front (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_valid       (port_valid),
      .o_req_ready       (port_ready),
      .i_req             (port_req),
      .i_req_data        (port_data),
      .i_colours         (i_colours),
      .i_rel_room        (i_rel_room),
      .i_visit_valid     (visit_valid),
      .i_visit_hold      (visit_hold),
      .i_visit           (visit),
      .o_visit_take      (visit_take),
      .i_replay_valid    (i_replay_valid),
      .i_replay          (i_replay),
      .o_replay_ready    (o_replay_ready),
      .o_wdb_wr_valid    (o_wdb_wr_valid),
      .o_wdb_wr          (o_wdb_wr),
      .i_wdb_free_valid  (i_wdb_free_valid),
      .i_wdb_free_idx    (i_wdb_free_idx),
      .o_wr_accept_valid (o_wr_accept_valid),
      .o_wr_accept_id    (o_wr_accept_id),
      .o_rel_accept_valid(o_rel_accept_valid),
      .o_rel_accept_id   (o_rel_accept_id),
      .i_open            (open),
      .i_command_room    (command_room),
      .i_port_room       (port_room),
      .i_fence_room      (fence_room),
      .i_acquire_sure    (acquire_sure),
      .i_acquire_drain   (acquire_drain),
      .i_ack_room        (ack_room),
      .i_advance         (advance),
      .o_s0_valid        (s0_valid),
      .o_s0_replay       (s0_replay),
      .o_s0              (s0),
      .o_s0_visit        (s0_visit),
      .o_s0_set          (s0_set),
      .o_s0_visit_info   (s0_visit_info),
      .o_fence_waiting   (fence_waiting)
  );

  // TAG ARRAY
  // A stalled T1 re-reads its own set, so its array data and forwarding stay current.
  always_comb begin
    fill_write             = '0;
    fill_write.valid       = i_tag_fill_valid;
    fill_write.way         = i_tag_fill.way;
    fill_write.set         = i_tag_fill.set;
    fill_write.data.valid  = i_tag_fill.valid;
    fill_write.mask.valid  = i_tag_fill.valid;
    fill_write.data.dirty  = i_tag_fill.dirty;
    fill_write.mask.dirty  = i_tag_fill.dirty;
    fill_write.data.poison = i_tag_fill.poison;
    fill_write.mask.poison = i_tag_fill.valid;
    fill_write.data.scope  = i_tag_fill.scope;
    fill_write.mask.scope  = scope_e'('1);
    fill_write.data.epoch  = i_tag_fill.epoch;
    fill_write.mask.epoch  = '1;
  end

  bzm_req_tags u_tags (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_walk_done (walk_done),
      .o_walk_valid(walk_valid),
      .o_walk_set  (walk_set),
      .i_read_valid(early_hold ? t1_valid_r : s0_valid),
      .i_read_set  (early_hold ? t1_set : s0_set),
      .i_t1_set    (t1_set),
      .o_t1_entries(t1_entries),
      .i_t2_write  (t2_write),
      .i_fill_write(fill_write),
      .o_hold      (tags_hold)
  );

  bzm_req_plru u_plru (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear_valid (walk_valid),
      .i_clear_set   (walk_set),
      .i_read_set    (t1_set),
      .o_read_bits   (t1_plru),
      .i_update_valid(plru_valid),
      .i_update_set  (line_set(t2_r.req.line)),
      .i_update_bits (plru_bits)
  );

  // T2 DECISION
  bzm_req_decide u_decide (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_decide            (request_decide),
      .i_replay            (t2_replay_r),
      .i_t2                (t2_r),
      .i_entries           (t2_entries_r),
      .i_hit               (t2_hit_r),
      .i_plru              (t2_plru_r),
      .i_hold_allowed      (hold_allowed),
      .o_hold              (late_hold),
      .i_merge_mode        (i_merge_mode),
      .i_epoch             (i_epoch),
      .i_mshr_t2           (i_mshr_t2),
      .i_mshr_free_count   (i_mshr_free_count),
      .i_mshr_free_entry   (i_mshr_free_entry),
      .i_target_free_count (i_target_free_count),
      .i_t2_order_block    (i_t2_order_block),
      .i_alloc_grant       (i_alloc_grant),
      .i_t2_fence_result   (i_t2_fence_result),
      .i_t2_fwt_hit        (i_t2_fwt_hit),
      .i_wb_free_count     (i_wb_free_count),
      .i_wb_free_idx       (i_wb_free_idx),
      .i_handover_busy     (handover_busy_r),
      .o_dcmd_valid        (decide_dcmd_valid),
      .o_dcmd              (decide_dcmd),
      .o_mshr_alloc_valid  (o_mshr_alloc_valid),
      .o_mshr_alloc        (o_mshr_alloc),
      .o_mshr_merge_valid  (o_mshr_merge_valid),
      .o_mshr_merge        (o_mshr_merge),
      .o_rq_update         (o_rq_update),
      .o_alloc_evt_valid   (o_alloc_evt_valid),
      .o_alloc_evt_group   (o_alloc_evt_group),
      .o_alloc_evt_reserved(o_alloc_evt_reserved),
      .o_resv_drop         (o_resv_drop),
      .o_t2_fence_valid    (o_t2_fence_valid),
      .o_t2_fence          (o_t2_fence),
      .o_wr_done_valid     (o_wr_done_valid),
      .o_wr_done           (o_wr_done),
      .o_wb_alloc_valid    (decide_wb_alloc_valid),
      .o_wb_alloc          (decide_wb_alloc),
      .o_tag_write         (decide_write),
      .o_tag_write_ways    (decide_write_onehot),
      .o_tag_merge_ways    (merge_ways),
      .o_plru_valid        (plru_valid),
      .o_plru_bits         (plru_bits),
      .o_evt_merge         (o_evt_merge),
      .o_evt_poison_drop   (decide_poison_drop)
  );

  // SET VISITS
  assign visit_t1_advance = advance && t1_valid_r;
  assign visit_t1_clean   = t1_visit_r && t1_visit_info_r.clean;
  assign visit_decide     = decide && t2_visit_r;
  assign request_evict    = decide_wb_alloc_valid &&
                            (decide_wb_alloc.evict || decide_wb_alloc.drop && decide_wb_alloc.sectors != '0);

  bzm_req_visit u_visit (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_regions            (i_regions),
      .i_default_policy     (i_default_policy),
      .i_region_commit      (i_region_commit),
      .i_region_commit_index(i_region_commit_index),
      .o_clean_busy         (o_clean_busy),
      .i_epoch              (i_epoch),
      .o_scrub_ok           (scrub_ok),
      .o_visit_valid        (visit_valid),
      .o_visit_hold         (visit_hold),
      .o_visit              (visit),
      .i_visit_take         (visit_take),
      .i_t1_advance         (visit_t1_advance),
      .i_t1_clean           (visit_t1_clean),
      .i_t1_way             (t1_visit_info_r.way),
      .i_t1_entries         (t1_entries),
      .i_t2_decide          (visit_decide),
      .i_t2_clean           (t2_visit_clean_r),
      .i_t2_set             (t2_visit_set_r),
      .i_t2_entries         (t2_entries_r),
      .i_wb_free_count      (i_wb_free_count),
      .i_wb_free_idx        (i_wb_free_idx),
      .o_tag_write          (visit_write),
      .o_dcmd_valid         (visit_dcmd_valid),
      .o_dcmd               (visit_dcmd),
      .o_wb_alloc_valid     (visit_wb_alloc_valid),
      .o_wb_alloc           (visit_wb_alloc),
      .o_evt_poison_drop    (visit_poison_drop),
      .i_evict_valid        (request_evict),
      .o_drain_gen          (drain_gen),
      .i_write_accept       (write_accept),
      .i_write_done         (write_done),
      .i_write_done_gen     (t2_r.req.drain_gen),
      .i_write_target_valid (write_target_valid),
      .i_write_target_entry (write_target_entry),
      .i_freed_valid        (i_freed_valid),
      .i_freed              (i_freed),
      .i_b_valid            (i_b_valid),
      .i_b_idx              (i_b_idx)
  );

  assign o_scrub_ok = scrub_ok;

  // WRITE DRAIN
  // Every write is counted at the port, whatever its policy, to keep the region lookup
  // off the counters. A write is done with once it leaves T2 without going back to the
  // queue.
  assign write_accept = port_write_accept;
  assign write_target_valid = (o_mshr_alloc_valid && o_mshr_alloc.target.is_write
                               && !o_mshr_alloc.quiet)
                            || (o_mshr_merge_valid && o_mshr_merge.target.is_write);
  assign write_target_entry = o_mshr_alloc_valid ? i_mshr_free_entry : o_mshr_merge.entry;
  assign write_done = request_decide && !late_hold && !o_rq_update.requeue &&
                      t2_r.req.op == OP_WRITE && !t2_r.req.bad;


  // A visit holds T2 alone, so its commands never meet those of a request, and its
  // tag write is zero otherwise. Both name the set of the T2 occupant.
  always_comb begin
    t2_write       = decide_write_ways;
    t2_write.set   = t2_visit_r ? t2_visit_set_r : decide_write.set;
    t2_write.valid = decide_write.valid || visit_write.valid;
    t2_write.ways  = decide_write_ways.ways | visit_write.ways;
    t2_write.data  = tag_entry_t'(decide_write.data | visit_write.data);
    t2_write.mask  = tag_entry_t'(decide_write.mask | visit_write.mask);
  end

  // the visit's set is kept in the pipeline next to the request record
  logic unused_visit_set;
  assign unused_visit_set = ^visit_write.set;

  // the decision gives its way in one-hot form as well
  logic unused_decide_way;
  assign unused_decide_way = ^decide_write.way;

  always_comb begin
    decide_write_ways.valid = decide_write.valid;
    decide_write_ways.ways  = decide_write_onehot;
    decide_write_ways.set   = decide_write.set;
    decide_write_ways.data  = decide_write.data;
    decide_write_ways.mask  = decide_write.mask;
  end

  assign o_dcmd_valid      = decide_dcmd_valid || visit_dcmd_valid;
  assign o_dcmd            = t2_visit_r ? visit_dcmd : decide_dcmd;
  assign o_wb_alloc_valid  = decide_wb_alloc_valid || visit_wb_alloc_valid;
  assign o_wb_alloc        = t2_visit_r ? visit_wb_alloc : decide_wb_alloc;
  assign o_evt_poison_drop = decide_poison_drop || visit_poison_drop;

  // LOOKUP
  // While T2 holds, the lookup names the T2 request again so that the other units
  // refresh their compares for it. Visits make no lookup.
  assign lookup_valid      = early_hold ? t2_valid_r && !t2_visit_r : t1_valid_r && !t1_visit_r;
  assign lookup_req        = early_hold ? t2_r.req : t1_r.req;

  always_comb begin
    o_lookup.valid    = lookup_valid && !lookup_req.bad &&
                        (lookup_req.op == OP_READ || op_ordered_as_write(lookup_req.op));
    o_lookup.line = lookup_req.line;
    o_lookup.scope = lookup_req.scope;
    o_lookup.sectors = chunk_sectors(lookup_req.half, lookup_req.mask);
    o_lookup.group = id_group(lookup_req.id);
    o_lookup.is_write = op_ordered_as_write(lookup_req.op);
    o_lookup.is_read = lookup_req.op == OP_READ;
    o_lookup.is_release = lookup_valid && !lookup_req.bad && lookup_req.op == OP_RELEASE;
    o_lookup.id = lookup_req.id;
  end

  logic unused_lookup;
  assign unused_lookup = ^{lookup_req.wdb, lookup_req.tag, lookup_req.policy, lookup_req.colour,
                          lookup_req.drain_gen, lookup_req.wait_all};

  // T1 TO T2
  // This cycle's T2 write and fill are ordered after T2's own view but before the
  // request behind it, so they are merged in on the way into the T2 registers.
  // The request's write is merged as decided. A visit in T2 has no request behind it.

  // the line mask comes only with a valid write
  assign t2_allocated = decide_write.mask.line_valid && decide_write.set == t1_set;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      tag_entry_t entry;
      if (advance) begin
        entry         = t1_entries[w];
        t2_hit_nxt[w] = t1_match[w];
        if (merge_ways[w] && decide_write.set == t1_set) begin
          entry = apply_write(entry, decide_write.data, decide_write.mask);
        end
        if (t2_allocated && merge_ways[w]) begin
          t2_hit_nxt[w] = t2_r.req.line == t1_r.req.line;
        end
        if (fill_write.valid && fill_write.way == WAY_W'(w) && fill_write.set == t1_set) begin
          entry = apply_write(entry, fill_write.data, fill_write.mask);
        end
      end else begin
        entry         = t2_entries_r[w];
        t2_hit_nxt[w] = t2_hit_r[w];
        if (fill_write.valid && fill_write.way == WAY_W'(w) && fill_write.set == line_set(
                t2_r.req.line
            )) begin
          entry = apply_write(entry, fill_write.data, fill_write.mask);
        end
      end
      t2_entries_nxt[w] = entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r   <= 1'b0;
      t2_valid_r   <= 1'b0;
      t1_visit_r   <= 1'b0;
      t2_visit_r   <= 1'b0;
      t2_fresh_r   <= 1'b1;
      hold_count_r <= '0;
    end else if (advance) begin
      t1_valid_r   <= s0_valid;
      t2_valid_r   <= t1_valid_r;
      t1_visit_r   <= s0_valid && s0_visit;
      t2_visit_r   <= t1_valid_r && t1_visit_r;
      t2_fresh_r   <= 1'b1;
      hold_count_r <= '0;
    end else begin
      t2_fresh_r   <= !late_hold;
      hold_count_r <= hold_count_r == 4'(HOLD_CYCLES) ? hold_count_r : hold_count_r + 1'b1;
    end
  end

  // The data unit writes a handed-over write-target mask two cycles after the
  // command, so the T2 after a handover records no write-target bytes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      handover_busy_r <= 1'b0;
    end else begin
      handover_busy_r <= decide_dcmd_valid && decide_dcmd.kind == DCMD_NA_COPY && decide_dcmd.wt_handover;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      t1_replay_r              <= s0_replay;
      t1_r                     <= s0;
      // a visit carries its set in the line field, so T1 reads it from a register
      t1_r.req.line[SET_W-1:0] <= s0_set;
      t2_replay_r              <= t1_replay_r;
      t2_r                     <= t1_r;
      t2_plru_r                <= t1_plru;
      t1_visit_info_r          <= s0_visit_info;
      t2_visit_clean_r         <= t1_visit_info_r.clean;
      t2_visit_set_r           <= t1_visit_info_r.set;
    end
    t2_entries_r <= t2_entries_nxt;
    t2_hit_r     <= t2_hit_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_not_ready_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !walk_done |-> !o_req_ready && !port_ready && !o_replay_ready)
  else $error("bzm_req: request port ready during the tag clear walk");
  a_visit_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t2_valid_r && t2_visit_r |-> !t1_valid_r)
  else $error("bzm_req: request in T1 behind a visit");
  a_dcmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dcmd_valid |-> i_dcmd_room != '0)
  else $error("bzm_req: data command issued without room");
  a_rq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rq_update.valid && o_rq_update.requeue && !o_rq_update.replay |-> i_rq_free != '0)
  else $error("bzm_req: request queued without room in the replay queue");

  // Acquires held by the replay queue, replays included. While there are none, the kept
  // places leave room for an acquire at the port whatever is between S0 and T2.
  logic [RQ_CNT_W-1:0] acquires_queued_r;
  logic                update_acquire;

  assign update_acquire = o_rq_update.valid && !o_rq_update.req.bad
                       && o_rq_update.req.op == OP_ACQUIRE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acquires_queued_r <= '0;
    end else if (update_acquire) begin
      acquires_queued_r <= acquires_queued_r
                         + RQ_CNT_W'(!o_rq_update.replay && o_rq_update.requeue)
                         - RQ_CNT_W'(o_rq_update.replay && !o_rq_update.requeue);
    end
  end

  a_acquire_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acquires_queued_r == '0 |-> fence_room)
  else $error("bzm_req: no replay queue place for an acquire while none is queued");
  c_acquire_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acquires_queued_r != '0);

  // Acquires taken from the port as sure, followed through the skid, T1 and T2.
  logic s0_sure;
  logic skid_full_r;
  logic skid_sure_r;
  logic t1_sure_r;
  logic t2_sure_r;

  assign s0_sure = skid_full_r ? skid_sure_r : port_valid && port_ready && acquire_sure;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_full_r <= 1'b0;
      skid_sure_r <= 1'b0;
      t1_sure_r   <= 1'b0;
      t2_sure_r   <= 1'b0;
    end else begin
      skid_full_r <= !advance && s0_valid;
      skid_sure_r <= !advance && s0_valid && s0_sure;
      if (advance) begin
        t1_sure_r <= s0_valid && s0_sure;
        t2_sure_r <= t1_valid_r && t1_sure_r;
      end
    end
  end

  a_sure_acquire_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    t2_sure_r && request_decide && !late_hold |-> o_t2_fence_valid && i_t2_fence_result.accept)
  else $error("bzm_req: acquire of requester %0d, sure to be taken at T2, was sent back",
              t2_r.req.id);

  // An acquire from the port finds a place in the T2 acknowledgment queue.
  a_acquire_ack_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    request_decide && !late_hold && !t2_replay_r && !t2_r.req.bad && t2_r.req.op == OP_ACQUIRE
    |-> i_ack_free != '0)
  else $error("bzm_req: acquire from the port reached T2 with the acknowledgment queue full");

  a_hold_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_hold |-> hold_count_r < 4'(HOLD_CYCLES))
  else $error("bzm_req: T2 held past %0d cycles", HOLD_CYCLES);
  a_decide_only_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mshr_alloc_valid || o_mshr_merge_valid || o_dcmd_valid || o_t2_fence_valid || o_rq_update.valid)
    |-> decide && !late_hold)
  else $error("bzm_req: T2 command without a current lookup");
  a_lookup_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      o_lookup.valid
  ) && (!o_lookup.valid || !$isunknown(
      o_lookup.line
  )))
  else $error("bzm_req: unknown lookup");
  a_alloc_entry_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mshr_alloc_valid |-> !$isunknown(
      o_mshr_alloc
  ))
  else $error("bzm_req: unknown allocation record");
  a_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {
        o_req_ready,
        o_replay_ready,
        o_dcmd_valid,
        o_mshr_alloc_valid,
        o_mshr_merge_valid,
        o_rq_update.valid,
        o_t2_fence_valid,
        o_wb_alloc_valid,
        o_wr_done_valid
      }
  ))
  else $error("bzm_req: unknown control output");
`endif

endmodule
