// Replay queue and MSHR admission for the requester groups.
module bzm_fair
  import bzm_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic       [    PERIOD_W-1:0] i_fair_period,
    // The lookup's scope and sectors are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_t                       i_lookup,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_t2_order_block,
    input  rq_update_t                    i_update,
    output logic                          o_replay_valid,
    output replay_t                       o_replay,
    input  logic                          i_replay_ready,
    output logic       [    RQ_CNT_W-1:0] o_free,
    input  logic       [ ENTRY_CNT_W-1:0] i_mshr_free_count,
    input  logic       [TARGET_CNT_W-1:0] i_target_free_count,
    input  logic                          i_freed_valid,
    input  logic       [     ENTRY_W-1:0] i_freed,
    input  logic       [    WB_CNT_W-1:0] i_wb_free_count,
    input  logic                          i_fence_slot_free,
    input  logic       [  REQUESTERS-1:0] i_rel_pending,
    input  logic                          i_scrub_ok,
    output logic                          o_alloc_grant,
    output logic                          o_entry_waiters,
    input  logic                          i_alloc_valid,
    input  logic       [     GROUP_W-1:0] i_alloc_group,
    input  logic                          i_alloc_reserved,
    input  logic                          i_resv_drop
);

  localparam int unsigned REQ_BITS = $bits(req_t);

  // SLOT STATE
  logic  [ RQ_ENTRIES-1:0] valid_r;
  logic  [ RQ_ENTRIES-1:0] flight_r;  // replaying between S0 and T2
  logic  [ RQ_ENTRIES-1:0] fired_r;  // named entry freed since arming
  logic  [ RQ_ENTRIES-1:0] granted_r;  // holds an admission reservation
  logic  [ RQ_ENTRIES-1:0] write_r;
  logic  [ RQ_ENTRIES-1:0] line_op_r;  // read or write, takes part in line order
  logic  [ RQ_ENTRIES-1:0] release_r;  // release, ordered behind its requester's releases
  wake_e                   wake_r                                                [RQ_ENTRIES];
  logic  [    ENTRY_W-1:0] named_r                                               [RQ_ENTRIES];
  logic  [     LINE_W-1:0] line_r                                                [RQ_ENTRIES];
  logic  [   REQ_ID_W-1:0] id_r                                                  [RQ_ENTRIES];
  // older_r[i][j]: slot j is older than slot i
  // ahead_r[i][j]: slot j is older than slot i and holds it back in line order
  logic  [ RQ_ENTRIES-1:0] older_r                                               [RQ_ENTRIES];
  logic  [ RQ_ENTRIES-1:0] ahead_r                                               [RQ_ENTRIES];
  logic  [   RQ_CNT_W-1:0] free_count_r;

  // QUEUE UPDATES
  logic                    push;
  logic                    rearm;
  logic                    release_slot;
  logic  [       RQ_W-1:0] push_slot;
  logic                    update_line_op;
  logic                    update_release;
  logic                    update_write;
  logic  [    GROUP_W-1:0] update_group;
  logic                    update_named_fired;
  logic  [ RQ_ENTRIES-1:0] push_ahead;
  logic  [ RQ_ENTRIES-1:0] kept;

  // WAKE AND SELECT
  logic  [ RQ_ENTRIES-1:0] wake_ok;
  logic  [ RQ_ENTRIES-1:0] blocked;
  logic  [ RQ_ENTRIES-1:0] ready;
  logic                    any_ready;
  logic  [       RQ_W-1:0] pick_slot;
  logic                    take;

  // OFFER
  logic                    offer_valid_r;
  logic  [       RQ_W-1:0] offer_slot_r;
  logic                    offer_reserved_r;
  logic                    offer_valid_nxt;
  logic  [       RQ_W-1:0] offer_slot_nxt;
  logic                    offer_reserved_nxt;
  logic  [   REQ_BITS-1:0] offer_req;

  // ORDER BLOCK FOR T2
  logic                    lookup_line_op;
  logic  [ RQ_ENTRIES-1:0] lookup_match;
  logic                    push_match;
  logic                    order_block_r;

  // ADMISSION
  logic  [ENTRY_CNT_W-1:0] reserved_r;
  logic  [ENTRY_CNT_W-1:0] reserved_nxt;
  logic  [ RQ_ENTRIES-1:0] waiter;
  logic  [     GROUPS-1:0] group_waits;
  logic                    room;
  logic                    grant;
  logic  [    GROUP_W-1:0] grant_group;
  logic  [    GROUP_W-1:0] grant_ptr_r;
  logic  [       RQ_W-1:0] grant_slot;

  // FAIRNESS PERIOD
  logic  [   PERIOD_W-1:0] elapsed_r;
  logic                    period_end;
  logic  [   PERIOD_W-1:0] alloc_count_r                                         [    GROUPS];

  // UPDATE DECODE
  assign push = i_update.valid && !i_update.replay && i_update.requeue;
  assign rearm = i_update.valid && i_update.replay && i_update.requeue;
  assign release_slot = i_update.valid && i_update.replay && !i_update.requeue;

  assign update_write = i_update.req.op == OP_WRITE;
  assign update_line_op = (i_update.req.op == OP_READ || update_write) && !i_update.req.bad;
  assign update_release = i_update.req.op == OP_RELEASE && !i_update.req.bad;
  assign update_group = id_group(i_update.req.id);
  assign update_named_fired = i_update.wake.kind == WAKE_NAMED && i_freed_valid
                           && i_freed == i_update.wake.entry;

  always_comb begin
    push_slot = '0;
    for (int i = RQ_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        push_slot = RQ_W'(i);
      end
    end
  end

  // Order conflicts of a pushed request with every queued one, computed once at the push.
  always_comb begin
    for (int j = 0; j < RQ_ENTRIES; j++) begin
      push_ahead[j] = valid_r[j] && line_op_r[j] && update_line_op
                   && line_r[j] == i_update.req.line
                   && (id_group(id_r[j]) == update_group || write_r[j])
                   || valid_r[j] && release_r[j] && update_release && id_r[j] == i_update.req.id;
      kept[j] = valid_r[j] && !(release_slot && i_update.slot == RQ_W'(j));
    end
  end

  // WAKE CONDITIONS
  always_comb begin
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      case (wake_r[i])
        WAKE_ORDER:   wake_ok[i] = 1'b1;
        WAKE_ENTRY:   wake_ok[i] = granted_r[i];
        WAKE_TARGET:  wake_ok[i] = i_target_free_count != '0;
        WAKE_NAMED:   wake_ok[i] = fired_r[i];
        WAKE_WB:      wake_ok[i] = i_wb_free_count != '0;
        WAKE_FENCE:   wake_ok[i] = i_fence_slot_free;
        WAKE_RELEASE: wake_ok[i] = !i_rel_pending[id_r[i]];
        WAKE_SCRUB:   wake_ok[i] = i_scrub_ok;
        default:      wake_ok[i] = 1'b0;
      endcase
      blocked[i] = |(ahead_r[i] & valid_r);
      ready[i]   = valid_r[i] && !flight_r[i] && wake_ok[i] && !blocked[i]
                && !(offer_valid_r && offer_slot_r == RQ_W'(i));
    end
  end

  // OLDEST READY SLOT
  always_comb begin
    any_ready = |ready;
    pick_slot = '0;
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      if (ready[i] && !(|(ready & older_r[i]))) begin
        pick_slot = RQ_W'(i);
      end
    end
  end

  // OFFER
  // The offer is registered and held until taken, so a level that drops after
  // the pick is seen only at T2, which requeues the request.
  assign take = offer_valid_r && i_replay_ready;

  always_comb begin
    offer_valid_nxt    = offer_valid_r;
    offer_slot_nxt     = offer_slot_r;
    offer_reserved_nxt = offer_reserved_r;
    if (!offer_valid_r || take) begin
      offer_valid_nxt    = any_ready;
      offer_slot_nxt     = pick_slot;
      offer_reserved_nxt = granted_r[pick_slot];
    end
  end

  bzm_ram_1r1w #(
      .DEPTH(RQ_ENTRIES),
      .WIDTH(REQ_BITS)
  ) u_payload (
      .i_clk  (i_clk),
      .i_re   (offer_valid_nxt),
      .i_raddr(offer_slot_nxt),
      .o_rdata(offer_req),
      .i_we   (push || rearm),
      .i_waddr(push ? push_slot : i_update.slot),
      .i_wdata(i_update.req),
      .i_wmask('1)
  );

  assign o_replay_valid    = offer_valid_r;
  assign o_replay.req      = req_t'(offer_req);
  assign o_replay.slot     = offer_slot_r;
  assign o_replay.reserved = offer_reserved_r;

  // ORDER BLOCK FOR T2
  // Slots freed in this cycle are left out and a push in this cycle is forwarded,
  // so the registered result matches the queue as T2 sees it.
  assign lookup_line_op    = i_lookup.valid && (i_lookup.is_read || i_lookup.is_write);

  always_comb begin
    for (int j = 0; j < RQ_ENTRIES; j++) begin
      lookup_match[j] = kept[j] && line_op_r[j] && line_r[j] == i_lookup.line &&
          (id_group(id_r[j]) == i_lookup.group || write_r[j])
          || kept[j] && release_r[j] && i_lookup.is_release && id_r[j] == i_lookup.id;
    end
  end

  assign push_match = push && update_line_op && i_update.req.line == i_lookup.line
                   && (update_group == i_lookup.group || update_write)
                   || push && update_release && i_lookup.is_release && i_update.req.id == i_lookup.id;

  assign o_t2_order_block = order_block_r;

  // ADMISSION
  assign room = i_mshr_free_count > reserved_r;

  always_comb begin
    group_waits = '0;
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      waiter[i] = valid_r[i] && !flight_r[i] && wake_r[i] == WAKE_ENTRY && !granted_r[i];
      if (waiter[i]) begin
        group_waits[id_group(id_r[i])] = 1'b1;
      end
    end
  end

  assign o_entry_waiters = |waiter;
  assign o_alloc_grant   = room && !o_entry_waiters;
  assign grant           = room && o_entry_waiters;

  // next group with a waiter after the last one served
  always_comb begin
    grant_group = grant_ptr_r;
    for (int k = GROUPS; k >= 1; k--) begin
      if (group_waits[GROUP_W'(grant_ptr_r+GROUP_W'(k))]) begin
        grant_group = grant_ptr_r + GROUP_W'(k);
      end
    end
  end

  // its oldest waiter
  always_comb begin
    logic [RQ_ENTRIES-1:0] candidates;
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      candidates[i] = waiter[i] && id_group(id_r[i]) == grant_group;
    end
    grant_slot = '0;
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      if (candidates[i] && !(|(candidates & older_r[i]))) begin
        grant_slot = RQ_W'(i);
      end
    end
  end

  assign reserved_nxt = reserved_r + ENTRY_CNT_W'(grant)
                      - ENTRY_CNT_W'(i_alloc_valid && i_alloc_reserved)
                      - ENTRY_CNT_W'(i_resv_drop);

  // FAIRNESS PERIOD
  assign period_end = 32'(elapsed_r) + 1 >= 32'(i_fair_period);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_r <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        alloc_count_r[g] <= '0;
      end
    end else begin
      elapsed_r <= period_end ? '0 : elapsed_r + 1'b1;
      for (int g = 0; g < GROUPS; g++) begin
        if (period_end) begin
          alloc_count_r[g] <= '0;
        end else if (i_alloc_valid && i_alloc_group == GROUP_W'(g)) begin
          alloc_count_r[g] <= alloc_count_r[g] + 1'b1;
        end
      end
    end
  end

  // SLOT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r          <= '0;
      flight_r         <= '0;
      fired_r          <= '0;
      granted_r        <= '0;
      write_r          <= '0;
      line_op_r        <= '0;
      release_r        <= '0;
      free_count_r     <= RQ_CNT_W'(RQ_ENTRIES);
      offer_valid_r    <= 1'b0;
      offer_slot_r     <= '0;
      offer_reserved_r <= 1'b0;
      order_block_r    <= 1'b0;
      reserved_r       <= '0;
      grant_ptr_r      <= '0;
      for (int i = 0; i < RQ_ENTRIES; i++) begin
        wake_r[i]  <= WAKE_ORDER;
        named_r[i] <= '0;
        line_r[i]  <= '0;
        id_r[i]    <= '0;
        older_r[i] <= '0;
        ahead_r[i] <= '0;
      end
    end else begin
      // named entry freed
      for (int i = 0; i < RQ_ENTRIES; i++) begin
        if (i_freed_valid && named_r[i] == i_freed) begin
          fired_r[i] <= 1'b1;
        end
      end

      // taken by S0
      if (take) begin
        flight_r[offer_slot_r]  <= 1'b1;
        granted_r[offer_slot_r] <= 1'b0;
      end

      // granted by admission
      if (grant) begin
        granted_r[grant_slot] <= 1'b1;
        grant_ptr_r           <= grant_group;
      end

      // back from T2
      if (rearm) begin
        flight_r[i_update.slot] <= 1'b0;
        wake_r[i_update.slot]   <= i_update.wake.kind;
        named_r[i_update.slot]  <= i_update.wake.entry;
        fired_r[i_update.slot]  <= update_named_fired;
      end
      if (release_slot) begin
        valid_r[i_update.slot]  <= 1'b0;
        flight_r[i_update.slot] <= 1'b0;
      end

      // new request, youngest in age
      if (push) begin
        valid_r[push_slot]   <= 1'b1;
        flight_r[push_slot]  <= 1'b0;
        granted_r[push_slot] <= 1'b0;
        fired_r[push_slot]   <= update_named_fired;
        wake_r[push_slot]    <= i_update.wake.kind;
        named_r[push_slot]   <= i_update.wake.entry;
        line_r[push_slot]    <= i_update.req.line;
        id_r[push_slot]      <= i_update.req.id;
        write_r[push_slot]   <= update_write;
        line_op_r[push_slot] <= update_line_op;
        release_r[push_slot] <= update_release;
        older_r[push_slot]   <= valid_r;
        ahead_r[push_slot]   <= push_ahead;
        for (int i = 0; i < RQ_ENTRIES; i++) begin
          older_r[i][push_slot] <= 1'b0;
          ahead_r[i][push_slot] <= 1'b0;
        end
      end

      free_count_r     <= free_count_r - RQ_CNT_W'(push) + RQ_CNT_W'(release_slot);
      offer_valid_r    <= offer_valid_nxt;
      offer_slot_r     <= offer_slot_nxt;
      offer_reserved_r <= offer_reserved_nxt;
      order_block_r    <= (lookup_line_op || i_lookup.is_release) && (|lookup_match || push_match);
      reserved_r       <= reserved_nxt;
    end
  end

  assign o_free = free_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [RQ_ENTRIES-1:0] flight_reserved_r;  // replaying with a reservation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_reserved_r <= '0;
    end else begin
      if (take) begin
        flight_reserved_r[offer_slot_r] <= offer_reserved_r;
      end
      if (rearm || release_slot) begin
        flight_reserved_r[i_update.slot] <= 1'b0;
      end
    end
  end

  logic [RQ_CNT_W-1:0]    empty_slots;
  logic [ENTRY_CNT_W-1:0] reserved_in_flight;
  always_comb begin
    empty_slots        = '0;
    reserved_in_flight = '0;
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      empty_slots        = empty_slots + RQ_CNT_W'(!valid_r[i]);
      reserved_in_flight = reserved_in_flight + ENTRY_CNT_W'(flight_reserved_r[i]);
    end
  end

  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !(&valid_r))
  else $error("bzm_fair: push into a full replay queue");

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      release_slot |-> valid_r[i_update.slot] && flight_r[i_update.slot])
  else $error("bzm_fair: slot %0d freed while not replaying", i_update.slot);

  a_rearm_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rearm |-> valid_r[i_update.slot] && flight_r[i_update.slot]
             && line_r[i_update.slot] == i_update.req.line && id_r[i_update.slot] == i_update.req.id)
  else
    $error(
        "bzm_fair: slot %0d re-armed while not replaying or with another request", i_update.slot
    );

  a_replay_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_valid && !i_replay_ready |=> o_replay_valid && $stable(
      o_replay
  ))
  else $error("bzm_fair: replay offer changed while waiting");

  a_offer_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_valid |-> valid_r[offer_slot_r] && !flight_r[offer_slot_r])
  else $error("bzm_fair: offered slot is empty or already replaying");

  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_r == empty_slots)
  else $error("bzm_fair: free count %0d, empty slots %0d", free_count_r, empty_slots);

  a_reserved_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(i_alloc_valid && i_alloc_reserved) + 32'(i_resv_drop) <= 32'(reserved_r))
  else $error("bzm_fair: reservation count underflows");

  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(reserved_r) <= 32'(i_mshr_free_count) + 32'(reserved_in_flight))
  else $error("bzm_fair: %0d reservations with %0d free entries", reserved_r, i_mshr_free_count);

  a_grant_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> waiter[grant_slot])
  else $error("bzm_fair: grant to a slot that does not wait for an entry");

  for (genvar g = 0; g < GROUPS; g++) begin : g_period_check
    a_alloc_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_count_r[g] <= elapsed_r)
    else $error("bzm_fair: group %0d allocation count passes the period", g);
  end
`endif

endmodule
