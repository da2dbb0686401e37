// S0 arbitration of staged requests, replays and set visits, and the write data buffer slots.
module bzm_req_front
  import bzm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // STAGED REQUEST
    input  logic                  i_req_valid,
    output logic                  o_req_ready,
    input  req_t                  i_req,
    input  logic [CHUNK_BITS-1:0] i_req_data,

    // RELEASE COLOURS
    input colour_t [REQUESTERS-1:0] i_colours,
    input logic    [REQUESTERS-1:0] i_rel_room, // another release may be accepted

    // SET VISITS
    input  logic   i_visit_valid,
    input  logic   i_visit_hold,
    input  visit_t i_visit,
    output logic   o_visit_take,

    // REPLAY QUEUE
    input  logic    i_replay_valid,
    input  replay_t i_replay,
    output logic    o_replay_ready,

    // WRITE DATA BUFFER
    output logic                      o_wdb_wr_valid,
    output wdb_write_t                o_wdb_wr,
    input  logic                      i_wdb_free_valid,
    input  logic       [   WDB_W-1:0] i_wdb_free_idx,
    output logic                      o_wr_accept_valid,
    output logic       [REQ_ID_W-1:0] o_wr_accept_id,
    output logic                      o_rel_accept_valid,
    output logic       [REQ_ID_W-1:0] o_rel_accept_id,

    // PIPELINE
    input  logic                i_open,           // S0 may take a fence
    input  logic                i_command_room,   // and other requests, with data command room
    input  logic                i_port_room,      // replay queue room for one more upstream request
    input  logic                i_fence_room,     // the same for an acquire, which may use the reserve
    input  logic                i_acquire_sure,   // T2 will take the acquire, so it needs no place
    input  logic                i_acquire_drain,  // the acquire waits only for T1 and T2 to clear
    input  logic                i_ack_room,       // T2 acknowledgment queue room for an acquire
    input  logic                i_advance,        // S0 moves to T1 at the end of this cycle
    output logic                o_s0_valid,
    output logic                o_s0_replay,
    output replay_t             o_s0,
    output logic                o_s0_visit,
    output logic    [SET_W-1:0] o_s0_set,         // the tag set S0 reads
    output visit_t              o_s0_visit_info,
    output logic                o_fence_waiting
);

  // SKID
  // A request taken in a cycle where T2 decides to hold waits here, and S0 takes
  // nothing else until it has moved on. This keeps the late hold off both ready outputs.
  logic                      skid_valid_r;
  logic                      skid_replay_r;
  replay_t                   skid_r;
  logic                      skid_visit_r;
  visit_t                    skid_visit_info_r;

  // UPSTREAM DECODE
  logic                      port_fence;
  logic                      port_acquire;
  logic                      port_write;
  logic                      port_drop;
  logic                      port_release;
  logic                      port_bad;
  replay_t                   port_entry;

  // WRITE DATA BUFFER SLOTS
  logic    [WDB_ENTRIES-1:0] wdb_free_r;  // one bit per free slot
  logic    [WDB_ENTRIES-1:0] wdb_free_nxt;
  logic    [      WDB_W-1:0] wdb_slot;
  logic                      wdb_any;

  // HANDSHAKES
  logic                      free_slot;
  logic                      fence_slot;
  logic                      fence_room;
  logic                      acquire_room;
  logic                      clean_held;  // a clean visit waits for a draining acquire
  logic                      scrub_visit;
  logic                      open;
  logic                      release_ok;
  logic                      fence_ok;
  logic                      fence_first;
  logic                      port_ok;
  logic                      port_take;
  logic                      replay_take;

  assign port_fence = i_req.op == OP_ACQUIRE || i_req.op == OP_RELEASE;
  assign port_acquire = i_req.op == OP_ACQUIRE;
  assign port_bad = i_req.bad;
  assign port_write = i_req.op == OP_WRITE && !port_bad;
  assign port_drop = i_req.op == OP_DROP && !port_bad;
  assign port_release = i_req.op == OP_RELEASE && !port_bad;

  always_comb begin
    wdb_slot = '0;
    for (int s = WDB_ENTRIES - 1; s >= 0; s--) begin
      if (wdb_free_r[s]) begin
        wdb_slot = WDB_W'(s);
      end
    end
  end

  assign wdb_any = |wdb_free_r;

  always_comb begin
    port_entry            = '0;
    port_entry.req        = i_req;
    port_entry.req.wdb    = port_write ? wdb_slot : '0;
    port_entry.req.colour = i_colours[i_req.id];
  end

  // ARBITRATION
  // A scrubber visit goes first, then a fence at the head of the port, then a clean
  // visit, then a replay, then the port. A release waits at the port while its
  // requester has COLOURS-1 releases outstanding, so that no two unanswered releases
  // share a colour. Replays pass it.
  // A fence also passes the clean walk's hold, which only has to keep writes off the
  // write buffer. Otherwise a clean visit and a scrubber visit ahead of an acquire,
  // or a long wait for a free write buffer entry, would break its 8-cycle answer.
  // For the same reason an acquire may use the replay queue places kept free of the
  // other requests, which fill the queue when writes wait for their Bs. Releases do not,
  // because a release sent back waits for an earlier release or a slot, and enough of
  // them would use up any reserve. An acquire that T2 is sure to take needs no place
  // at all. When only reads or writes in T1 and T2 keep it from being sure, it keeps
  // replays and clean visits out of S0 until they have left.
  // An acquire also waits until the T2 acknowledgment queue has a place for it, so
  // that T2 never sends one back for a full queue.
  // A fence issues no data command and needs no room for one, unless it is bad.
  assign free_slot      = i_open && i_command_room && !skid_valid_r;
  assign fence_slot     = i_open && (i_command_room || !port_bad) && !skid_valid_r;
  assign acquire_room   = port_bad || (i_fence_room || i_acquire_sure) && i_ack_room;
  assign fence_room     = port_acquire ? acquire_room : i_port_room;
  assign scrub_visit    = i_visit_valid && !i_visit.clean;
  assign release_ok     = !port_release || i_rel_room[i_req.id];
  assign fence_ok       = fence_slot && !scrub_visit && fence_room && release_ok;
  assign fence_first    = i_req_valid && port_fence && fence_ok;
  assign clean_held     = i_acquire_drain && i_visit.clean;
  assign o_visit_take   = free_slot && i_visit_valid && !fence_first && !clean_held;
  assign open           = free_slot && !i_visit_valid && !i_visit_hold;
  assign port_ok        = open && i_port_room && (!port_write || wdb_any) && release_ok;
  assign o_req_ready    = port_fence ? fence_ok : port_ok && !i_replay_valid;
  assign o_replay_ready = open && !fence_first && !i_acquire_drain;
  assign port_take      = i_req_valid && o_req_ready;
  assign replay_take    = i_replay_valid && o_replay_ready;

  always_comb begin
    o_s0_valid      = 1'b0;
    o_s0_replay     = 1'b0;
    o_s0            = port_entry;
    o_s0_visit      = 1'b0;
    o_s0_visit_info = i_visit;
    if (skid_valid_r) begin
      o_s0_valid      = 1'b1;
      o_s0_replay     = skid_replay_r;
      o_s0            = skid_r;
      o_s0_visit      = skid_visit_r;
      o_s0_visit_info = skid_visit_info_r;
    end else if (o_visit_take) begin
      o_s0_valid = 1'b1;
      o_s0_visit = 1'b1;
    end else if (replay_take) begin
      o_s0_valid  = 1'b1;
      o_s0_replay = 1'b1;
      o_s0        = i_replay;
    end else if (port_take) begin
      o_s0_valid = 1'b1;
    end
  end

  // A visit uses only the set of its record, so only those bits are selected for it.
  always_comb begin
    o_s0_set = line_set(o_s0.req.line);
    if (o_s0_visit) begin
      o_s0_set = o_s0_visit_info.set;
    end
  end

  assign o_fence_waiting = (i_req_valid && port_fence) ||
                           (skid_valid_r && !skid_visit_r &&
                            (skid_r.req.op == OP_ACQUIRE || skid_r.req.op == OP_RELEASE));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= 1'b0;
    end else if (i_advance) begin
      skid_valid_r <= 1'b0;
    end else if (o_s0_valid) begin
      skid_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_advance && o_s0_valid && !skid_valid_r) begin
      skid_replay_r     <= o_s0_replay;
      skid_r            <= o_s0;
      skid_visit_r      <= o_s0_visit;
      skid_visit_info_r <= o_s0_visit_info;
    end
  end

  // WRITE DATA
  assign o_wdb_wr_valid     = port_take && port_write;
  assign o_wdb_wr.idx       = wdb_slot;
  assign o_wdb_wr.data      = i_req_data;
  assign o_wdb_wr.mask      = i_req.mask;
  assign o_wr_accept_valid  = port_take && (port_write || port_drop);
  assign o_wr_accept_id     = i_req.id;
  assign o_rel_accept_valid = port_take && port_release;
  assign o_rel_accept_id    = i_req.id;

  always_comb begin
    wdb_free_nxt = wdb_free_r;
    if (o_wdb_wr_valid) begin
      wdb_free_nxt[wdb_slot] = 1'b0;
    end
    if (i_wdb_free_valid) begin
      wdb_free_nxt[i_wdb_free_idx] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wdb_free_r <= '1;
    end else begin
      wdb_free_r <= wdb_free_nxt;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && (i_req.op == OP_ACQUIRE || $stable(
      i_req
  ) && $stable(
      i_req_data
  )))
  else $error("bzm_req_front: staged request withdrawn or changed before it was taken");
  a_replay_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_replay_valid && !o_replay_ready |=> i_replay_valid)
  else $error("bzm_req_front: replay withdrawn before it was accepted");
  a_wdb_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wdb_wr_valid |-> wdb_free_r[wdb_slot])
  else $error("bzm_req_front: write data buffer slot %0d allocated twice", wdb_slot);
  a_wdb_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wdb_free_valid |-> !wdb_free_r[i_wdb_free_idx])
  else $error("bzm_req_front: write data buffer slot %0d freed while free", i_wdb_free_idx);
  a_wdb_free_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wdb_free_valid && o_wdb_wr_valid |-> i_wdb_free_idx != wdb_slot)
  else $error("bzm_req_front: write data buffer slot freed and allocated together");
  a_skid_blocks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    skid_valid_r |-> !port_take && !replay_take)
  else $error("bzm_req_front: new request taken while the skid is full");
  a_release_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rel_accept_valid |-> i_rel_room[o_rel_accept_id])
  else $error("bzm_req_front: release of requester %0d accepted without room", o_rel_accept_id);
  c_release_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && port_release && !i_rel_room[i_req.id]);
  a_scrub_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_slot && scrub_visit |-> o_visit_take)
  else $error("bzm_req_front: scrubber visit not taken while S0 was free");
  a_hold_fences_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_take && i_visit_hold |-> port_fence)
  else $error("bzm_req_front: request other than a fence taken during the clean walk's hold");
  c_fence_passes_visit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) port_take && i_visit_valid);
  c_fence_passes_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) port_take && i_visit_hold);
  c_fence_uses_reserve :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) port_take && port_acquire && !i_port_room);
  c_acquire_without_place :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) port_take && port_acquire && !i_fence_room);
  c_acquire_drains :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && i_acquire_drain && free_slot && (i_replay_valid || i_visit_valid && i_visit.clean));
  a_drain_acquire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_acquire_drain |-> i_req_valid && port_acquire && !port_bad && !i_fence_room)
  else $error("bzm_req_front: S0 drained for a request that is not an acquire short of a place");
  c_fence_without_command_room :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) port_take && port_fence && !i_command_room);
  c_acquire_waits_ack_room :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && port_acquire && !i_ack_room && fence_slot && i_fence_room);
  a_release_leaves_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) port_take && port_release |-> i_port_room)
  else $error("bzm_req_front: release taken into the replay queue places kept for acquires");
  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {port_take, replay_take, o_visit_take}
  ))
  else $error("bzm_req_front: two of port, replay and visit taken in one cycle");

  // COVER POINTS
  c_request_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid && !o_req_ready);
`endif

endmodule
