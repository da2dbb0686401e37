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
  localparam int unsigned CREDIT_W = RQ_CNT_W;  // credits never exceed the queued waiters
  localparam int unsigned COUNT_W = PERIOD_W + 1;  // allocations in a period, less the credits
  localparam int unsigned QUADS = GROUPS / 4;

  function automatic logic signed [COUNT_W-1:0] larger(input logic signed [COUNT_W-1:0] a,
                                                      input logic signed [COUNT_W-1:0] b);
    return a > b ? a : b;
  endfunction

  // A queued request holds back a lookup of its line from its group, or of any group when
  // it is a write. A queued release holds back its requester's next release. Only these
  // fields of the two records are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic order_match(input req_t req, input lookup_t lookup);
    logic is_write;
    logic is_line_op;
    logic is_release;
    logic line_held;
    logic release_held;
    is_write     = op_ordered_as_write(req.op);
    is_line_op   = (req.op == OP_READ || is_write) && !req.bad;
    is_release   = req.op == OP_RELEASE && !req.bad;
    line_held    = req.line == lookup.line && (id_group(req.id) == lookup.group || is_write);
    release_held = lookup.is_release && req.id == lookup.id;
    return is_line_op && line_held || is_release && release_held;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SLOT STATE
  logic [RQ_ENTRIES-1:0] valid_r;
  logic [RQ_ENTRIES-1:0] flight_r;  // replaying between S0 and T2
  logic [RQ_ENTRIES-1:0] fired_r;  // named entry freed since arming
  logic [RQ_ENTRIES-1:0] granted_r;  // holds an admission reservation
  logic [RQ_ENTRIES-1:0] waiter_r;  // copy of waiter for the T2 admission
  (* keep *) logic [RQ_ENTRIES-1:0] free_r;  // copy of ~valid_r for the field loads
  logic [RQ_ENTRIES-1:0] write_r;
  logic [RQ_ENTRIES-1:0] line_op_r;  // read or write, takes part in line order
  logic [RQ_ENTRIES-1:0] release_r;  // release, ordered behind its requester's releases
  wake_e wake_r[RQ_ENTRIES];
  logic [ENTRY_W-1:0] named_r[RQ_ENTRIES];
  logic [LINE_W-1:0] line_r[RQ_ENTRIES];
  logic [REQ_ID_W-1:0] id_r[RQ_ENTRIES];
  // older_r[i][j]: slot j is older than slot i
  // ahead_r[i][j]: slot j is older than slot i and holds it back in line order
  logic [RQ_ENTRIES-1:0] older_r[RQ_ENTRIES];
  logic [RQ_ENTRIES-1:0] ahead_r[RQ_ENTRIES];
  logic [RQ_CNT_W-1:0] free_count_r;

  // QUEUE UPDATES
  rq_update_t update_r;  // T2 result, applied one cycle later
  logic update_fired_r;  // its named entry was freed in the T2 cycle
  logic push_now;
  logic release_now;
  logic update_named_fired;
  logic push;
  logic rearm;
  logic release_slot;
  logic [RQ_W-1:0] push_slot;
  logic update_line_op;
  logic update_release;
  logic update_write;
  logic [GROUP_W-1:0] update_group;
  logic update_fired;
  logic [RQ_ENTRIES-1:0] push_ahead;

  // WAKE AND SELECT
  logic [RQ_ENTRIES-1:0] wake_ok;
  logic [RQ_ENTRIES-1:0] blocked;
  logic [RQ_ENTRIES-1:0] ready;
  logic any_ready;
  logic [RQ_ENTRIES-1:0] pick;
  logic [RQ_W-1:0] pick_slot;
  logic take;

  // OFFER
  logic offer_valid_r;
  logic [RQ_W-1:0] offer_slot_r;
  logic offer_reserved_r;
  logic offer_valid_nxt;
  logic [RQ_W-1:0] offer_slot_nxt;
  logic offer_reserved_nxt;
  logic [REQ_BITS-1:0] offer_req;

  // ORDER BLOCK FOR T2
  logic lookup_ordered;
  logic [RQ_ENTRIES-1:0] lookup_match;
  logic queued_match;
  logic queued_match_kept;
  logic pending_match;
  logic push_match;
  logic order_block_nxt;
  logic order_block_r;

  // ADMISSION
  logic [ENTRY_CNT_W-1:0] reserved_r;  // before the returns of the last cycle
  logic [ENTRY_CNT_W-1:0] committed_r;  // reservations and credits, before the returns
  logic [1:0] returned_r;  // reservations that T2 returned in the last cycle
  logic [ENTRY_CNT_W-1:0] reserved;
  logic [ENTRY_CNT_W-1:0] reserved_nxt;
  logic [ENTRY_CNT_W-1:0] committed;
  logic [ENTRY_CNT_W-1:0] committed_nxt;
  logic [RQ_ENTRIES-1:0] waiter;
  logic waiter_pending;
  logic [GROUPS-1:0] group_waits;
  logic [GROUPS-1:0] credited_waits;
  logic [GROUPS-1:0] pool;
  logic room;  // an entry for a group with credits
  logic room_shared;  // an entry for a group without credits
  logic [GROUP_W-1:0] t2_group_r;  // group of the request in T2
  logic [GROUP_W-1:0] grant_group_r;  // group whose oldest waiter is granted next
  logic [GROUP_W-1:0] grant_group_nxt;
  logic [GROUP_W-1:0] rotate_group;
  logic [RQ_ENTRIES-1:0] candidates;
  logic [RQ_ENTRIES-1:0] grant_pick;
  logic grant_credited;
  logic grant;
  logic grant_use;  // a grant that uses a credit
  logic direct_use;  // a miss that allocates in T2 and uses a credit

  // CREDITS
  logic [CREDIT_W-1:0] credits_r[GROUPS];
  logic [GROUPS-1:0] credited_r;  // credits_r is not zero
  logic [ENTRY_CNT_W-1:0] credit_sum_r;
  logic direct_use_r;  // a direct use of the last cycle, not yet in credits_r
  logic [GROUP_W-1:0] direct_group_r;
  logic [GROUPS-1:0] direct_pending;
  logic direct_spent;  // the pending use still finds its credit
  logic [GROUPS-1:0] credited;  // credits left after the pending use
  logic [CREDIT_W-1:0] credits_nxt[GROUPS];
  logic [ENTRY_CNT_W-1:0] credit_total;

  // FAIRNESS PERIOD
  logic [PERIOD_W-1:0] elapsed_r;
  logic [PERIOD_W-1:0] period_last_r;  // FAIR_PERIOD less one, registered
  logic period_end;
  logic alloc_valid_r;  // T2 allocation of the last cycle
  logic [GROUP_W-1:0] alloc_group_r;
  logic [GROUPS-1:0] allocated;
  logic signed [COUNT_W-1:0] alloc_count_r[GROUPS];

  // PERIOD END PIPELINE
  logic capture_r;  // the cycle after a period end
  logic snapshot_valid_r;
  logic quad_valid_r;
  logic threshold_valid_r;
  logic credit_valid_r;
  logic apply;
  logic signed [COUNT_W-1:0] snapshot_r[GROUPS];
  logic [CREDIT_W-1:0] backlog[GROUPS];
  logic [CREDIT_W-1:0] backlog_r[GROUPS];
  logic signed [COUNT_W-1:0] quad_max_r[QUADS];
  logic signed [COUNT_W-1:0] threshold_r;
  logic [CREDIT_W-1:0] credit_new_r[GROUPS];

  // UPDATE DECODE
  // The T2 result is registered and applied to the slots in the next cycle, so no slot
  // state waits on the T2 decision. o_free counts the registered update as applied, and
  // the order block forwards it.
  assign push_now = i_update.valid && !i_update.replay && i_update.requeue;
  assign release_now = i_update.valid && i_update.replay && !i_update.requeue;
  assign update_named_fired = i_update.wake.kind == WAKE_NAMED && i_freed_valid
                           && i_freed == i_update.wake.entry;

  assign push = update_r.valid && !update_r.replay && update_r.requeue;
  assign rearm = update_r.valid && update_r.replay && update_r.requeue;
  assign release_slot = update_r.valid && update_r.replay && !update_r.requeue;

  assign update_write = op_ordered_as_write(update_r.req.op);
  assign update_line_op = (update_r.req.op == OP_READ || update_write) && !update_r.req.bad;
  assign update_release = update_r.req.op == OP_RELEASE && !update_r.req.bad;
  assign update_group = id_group(update_r.req.id);
  assign update_fired = update_fired_r || update_r.wake.kind == WAKE_NAMED && i_freed_valid
                     && i_freed == update_r.wake.entry;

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
                   && line_r[j] == update_r.req.line
                   && (id_group(id_r[j]) == update_group || write_r[j]) ||
        valid_r[j] && release_r[j] && update_release && id_r[j] == update_r.req.id;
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
      pick[i] = ready[i] && !(|(ready & older_r[i]));
      if (pick[i]) begin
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
      offer_reserved_nxt = |(pick & granted_r);
    end
  end

  // The payload is not accessed in reset, because with 35 slots a slot register that
  // holds its power-up value can name a place beyond the RAM.
  bzm_ram_1r1w #(
    .DEPTH(RQ_ENTRIES),
    .WIDTH(REQ_BITS)
  ) u_payload (
    .i_clk  (i_clk),
    .i_re   (offer_valid_nxt && i_rst_n),
    .i_raddr(offer_slot_nxt),
    .o_rdata(offer_req),
    .i_we   ((push || rearm) && i_rst_n),
    .i_waddr(push ? push_slot : update_r.slot),
    .i_wdata(update_r.req),
    .i_wmask('1)
  );

  assign o_replay_valid = offer_valid_r;
  assign o_replay.req = req_t'(offer_req);
  assign o_replay.slot = offer_slot_r;
  assign o_replay.reserved = offer_reserved_r;

  // ORDER BLOCK FOR T2
  // The result must match the queue as T2 sees it in the next cycle, so the registered
  // update and the update of this cycle are both forwarded. The late T2 signals only
  // select at the end. A second OR leaves out the slot freed now, and a push now is
  // qualified by a match computed ahead of it.
  assign lookup_ordered = i_lookup.valid && (i_lookup.is_read || i_lookup.is_write)
                       || i_lookup.is_release;

  always_comb begin
    for (int j = 0; j < RQ_ENTRIES; j++) begin
      lookup_match[j] = valid_r[j] && !(release_slot && update_r.slot == RQ_W'(j))
          && (line_op_r[j] && line_r[j] == i_lookup.line
              && (id_group(id_r[j]) == i_lookup.group || write_r[j]) ||
        release_r[j] && i_lookup.is_release && id_r[j] == i_lookup.id);
    end
  end

  assign queued_match = |lookup_match;
  assign queued_match_kept = |(lookup_match & ~(RQ_ENTRIES'(1) << i_update.slot));

  assign pending_match = push && order_match(update_r.req, i_lookup);
  assign push_match = push_now && order_match(i_update.req, i_lookup);

  assign order_block_nxt = lookup_ordered
                        && ((release_now ? queued_match_kept : queued_match) || pending_match
                            || push_match);
  assign o_t2_order_block = order_block_r;

  // ADMISSION
  // Two stages. The first registers the group next in rotation that has waiters, among
  // the groups holding credits when any of them waits, and keeps it while there is no
  // room. The second grants the oldest waiter of that group from a one-hot pick. A
  // waiter whose update is still registered counts for o_entry_waiters, so new misses do
  // not pass it. The returns of reservations come late from T2, so they are registered
  // and subtracted in the next cycle.
  assign reserved    = reserved_r - ENTRY_CNT_W'(returned_r);
  assign committed   = committed_r - ENTRY_CNT_W'(returned_r);
  assign room        = i_mshr_free_count > reserved;
  assign room_shared = i_mshr_free_count > committed;

  always_comb begin
    group_waits = '0;
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      waiter[i] = valid_r[i] && !flight_r[i] && wake_r[i] == WAKE_ENTRY && !granted_r[i];
      if (waiter_r[i]) begin
        group_waits[id_group(id_r[i])] = 1'b1;
      end
    end
    credited_waits = group_waits & credited;
    pool = credited_waits != '0 ? credited_waits : group_waits;
  end

  // T2, the group rotation and the grant read the waiters from registers of their own,
  // because valid_r drives the whole queue and its fan-out made all three late.
  assign waiter_pending = update_r.valid && update_r.requeue && update_r.wake.kind == WAKE_ENTRY;
  assign o_entry_waiters = |waiter_r || waiter_pending;

  // The request in T2 is the one the last lookup named whenever T2 decides.
  assign o_alloc_grant = !o_entry_waiters && (credited[t2_group_r] ? room : room_shared);

  // oldest waiter of the selected group
  always_comb begin
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      candidates[i] = waiter_r[i] && id_group(id_r[i]) == grant_group_r;
    end
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      grant_pick[i] = candidates[i] && !(|(candidates & older_r[i]));
    end
  end

  // A group chosen before credits were applied yields to a credited group that waits.
  assign grant_credited = credited[grant_group_r];
  assign grant = |candidates && (grant_credited ? room : room_shared && credited_waits == '0);

  // next group of the pool after the selected one
  always_comb begin
    rotate_group = grant_group_r;
    for (int k = GROUPS; k >= 1; k--) begin
      if (pool[GROUP_W'(grant_group_r+GROUP_W'(k))]) begin
        rotate_group = grant_group_r + GROUP_W'(k);
      end
    end
    grant_group_nxt = !grant && pool[grant_group_r] ? grant_group_r : rotate_group;
  end

  // CREDIT USE
  // A grant turns a credit into a reservation, and a miss allocating in T2 spends one
  // directly. The T2 allocation comes late, so a direct use is registered and taken
  // off the credits one cycle later. Until then the group counts as credited only when
  // a credit is left beyond it, and the credit sum still holds it, which makes the
  // rule for the other groups stricter for that cycle and never looser. A grant and a
  // direct use never meet, because T2 allocates directly only while no request waits,
  // and a new waiter reaches the slots two cycles after its T2.
  assign grant_use  = grant && grant_credited;
  assign direct_use = i_alloc_valid && !i_alloc_reserved && credited[i_alloc_group];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      direct_pending[g] = direct_use_r && direct_group_r == GROUP_W'(g);
      credited[g]       = credited_r[g] && !(direct_pending[g] && credits_r[g] == CREDIT_W'(1));
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      credits_nxt[g] = credits_r[g] - CREDIT_W'(grant_use && grant_group_r == GROUP_W'(g))
                     - CREDIT_W'(direct_pending[g] && credited_r[g]);
    end
  end

  assign direct_spent = direct_use_r && credited_r[direct_group_r];

  always_comb begin
    credit_total = '0;
    for (int g = 0; g < GROUPS; g++) begin
      credit_total = credit_total + ENTRY_CNT_W'(credit_new_r[g]);
    end
  end

  assign reserved_nxt = reserved + ENTRY_CNT_W'(grant);

  always_comb begin
    if (period_end) begin
      committed_nxt = reserved_nxt;
    end else if (apply) begin
      committed_nxt = reserved_nxt + credit_total;
    end else begin
      committed_nxt = committed + ENTRY_CNT_W'(grant && !grant_credited)
                    - ENTRY_CNT_W'(direct_spent);
    end
  end

  // FAIRNESS PERIOD
  // The period ends in the cycle that completes FAIR_PERIOD cycles, and every credit
  // lapses there. The period length is taken one cycle after a FAIR_PERIOD write. T2 allocations are counted one cycle late, so the counts, with the
  // allocation of the period's last cycle, and the waiters per group are captured in
  // the cycle after, where the counts restart at zero. The credits are computed over
  // the next four cycles and, when no later period end cut the computation short,
  // applied in the fourth, where each count is lowered by the credits of its group.
  assign period_end = elapsed_r >= period_last_r;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      allocated[g] = alloc_valid_r && alloc_group_r == GROUP_W'(g);
      backlog[g]   = '0;
      for (int i = 0; i < RQ_ENTRIES; i++) begin
        backlog[g] = backlog[g] + CREDIT_W'(waiter[i] && id_group(id_r[i]) == GROUP_W'(g));
      end
    end
  end

  assign apply = credit_valid_r && !period_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elapsed_r         <= '0;
      period_last_r     <= PERIOD_W'(FAIR_PERIOD_RESET - 1);
      alloc_valid_r     <= 1'b0;
      alloc_group_r     <= '0;
      direct_use_r      <= 1'b0;
      direct_group_r    <= '0;
      capture_r         <= 1'b0;
      snapshot_valid_r  <= 1'b0;
      quad_valid_r      <= 1'b0;
      threshold_valid_r <= 1'b0;
      credit_valid_r    <= 1'b0;
      threshold_r       <= '0;
      credited_r        <= '0;
      credit_sum_r      <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        alloc_count_r[g] <= '0;
        snapshot_r[g]    <= '0;
        backlog_r[g]     <= '0;
        credit_new_r[g]  <= '0;
        credits_r[g]     <= '0;
      end
      for (int q = 0; q < QUADS; q++) begin
        quad_max_r[q] <= '0;
      end
    end else begin
      elapsed_r         <= period_end ? '0 : elapsed_r + 1'b1;
      period_last_r     <= i_fair_period - 1'b1;
      alloc_valid_r     <= i_alloc_valid;
      alloc_group_r     <= i_alloc_group;
      direct_use_r      <= direct_use;
      direct_group_r    <= i_alloc_group;
      capture_r         <= period_end;
      snapshot_valid_r  <= capture_r && !period_end;
      quad_valid_r      <= snapshot_valid_r && !period_end;
      threshold_valid_r <= quad_valid_r && !period_end;
      credit_valid_r    <= threshold_valid_r && !period_end;

      // counts and captures
      for (int g = 0; g < GROUPS; g++) begin
        if (capture_r) begin
          snapshot_r[g]    <= alloc_count_r[g] + COUNT_W'(allocated[g]);
          backlog_r[g]     <= backlog[g];
          alloc_count_r[g] <= '0;
        end else if (apply) begin
          alloc_count_r[g] <= alloc_count_r[g] + COUNT_W'(allocated[g]) - COUNT_W'(credit_new_r[g]);
        end else begin
          alloc_count_r[g] <= alloc_count_r[g] + COUNT_W'(allocated[g]);
        end
      end

      // threshold in two stages of two compares, then the deficit capped by the backlog
      for (int q = 0; q < QUADS; q++) begin
        quad_max_r[q] <= larger(larger(snapshot_r[4*q], snapshot_r[4*q+1]),
                                larger(snapshot_r[4*q+2], snapshot_r[4*q+3]));
      end
      threshold_r <= larger(larger(quad_max_r[0], quad_max_r[1]),
                            larger(quad_max_r[2], quad_max_r[3]));
      for (int g = 0; g < GROUPS; g++) begin
        if (threshold_r - snapshot_r[g] > COUNT_W'(backlog_r[g])) begin
          credit_new_r[g] <= backlog_r[g];
        end else begin
          credit_new_r[g] <= CREDIT_W'(threshold_r - snapshot_r[g]);
        end
      end

      // credits
      for (int g = 0; g < GROUPS; g++) begin
        if (period_end) begin
          credits_r[g]  <= '0;
          credited_r[g] <= 1'b0;
        end else if (apply) begin
          credits_r[g]  <= credit_new_r[g];
          credited_r[g] <= credit_new_r[g] != '0;
        end else begin
          credits_r[g]  <= credits_nxt[g];
          credited_r[g] <= credits_nxt[g] != '0;
        end
      end
      if (period_end) begin
        credit_sum_r <= '0;
      end else if (apply) begin
        credit_sum_r <= credit_total;
      end else begin
        credit_sum_r <= credit_sum_r - ENTRY_CNT_W'(grant_use) - ENTRY_CNT_W'(direct_spent);
      end
    end
  end

  // SLOT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_r         <= '0;
      update_fired_r   <= 1'b0;
      valid_r          <= '0;
      flight_r         <= '0;
      fired_r          <= '0;
      granted_r        <= '0;
      waiter_r         <= '0;
      free_r           <= '1;
      write_r          <= '0;
      line_op_r        <= '0;
      release_r        <= '0;
      free_count_r     <= RQ_CNT_W'(RQ_ENTRIES);
      offer_valid_r    <= 1'b0;
      offer_slot_r     <= '0;
      offer_reserved_r <= 1'b0;
      order_block_r    <= 1'b0;
      reserved_r       <= '0;
      committed_r      <= '0;
      returned_r       <= '0;
      t2_group_r       <= '0;
      grant_group_r    <= '0;
      for (int i = 0; i < RQ_ENTRIES; i++) begin
        wake_r[i]  <= WAKE_ORDER;
        named_r[i] <= '0;
        line_r[i]  <= '0;
        id_r[i]    <= '0;
        older_r[i] <= '0;
        ahead_r[i] <= '0;
      end
    end else begin
      // Loaded only with a valid update, so it never merges with the free-running copies
      // of the T2 request in other units and keeps its fan-out to itself.
      if (i_update.valid) begin
        update_r <= i_update;
      end else begin
        update_r.valid <= 1'b0;
      end
      update_fired_r <= update_named_fired;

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
        waiter_r[offer_slot_r]  <= 1'b0;
      end

      // granted by admission
      for (int i = 0; i < RQ_ENTRIES; i++) begin
        if (grant && grant_pick[i]) begin
          granted_r[i] <= 1'b1;
          waiter_r[i]  <= 1'b0;
        end
      end
      grant_group_r <= grant_group_nxt;

      // Back from T2. A re-armed slot becomes the youngest in age, so an older slot
      // that keeps failing T2 passes a waiting slot at most once. Line order is kept
      // by ahead_r, which does not change.
      if (rearm) begin
        flight_r[update_r.slot] <= 1'b0;
        wake_r[update_r.slot]   <= update_r.wake.kind;
        named_r[update_r.slot]  <= update_r.wake.entry;
        fired_r[update_r.slot]  <= update_fired;
        waiter_r[update_r.slot] <= update_r.wake.kind == WAKE_ENTRY && !granted_r[update_r.slot];
        older_r[update_r.slot]  <= valid_r & ~(RQ_ENTRIES'(1) << update_r.slot);
        for (int i = 0; i < RQ_ENTRIES; i++) begin
          older_r[i][update_r.slot] <= 1'b0;
        end
      end
      if (release_slot) begin
        valid_r[update_r.slot]  <= 1'b0;
        flight_r[update_r.slot] <= 1'b0;
        waiter_r[update_r.slot] <= 1'b0;
        free_r[update_r.slot]   <= 1'b1;
      end

      // new request, youngest in age
      if (push) begin
        valid_r[push_slot]   <= 1'b1;
        free_r[push_slot]    <= 1'b0;
        flight_r[push_slot]  <= 1'b0;
        granted_r[push_slot] <= 1'b0;
        waiter_r[push_slot]  <= update_r.wake.kind == WAKE_ENTRY;
        fired_r[push_slot]   <= update_fired;
        wake_r[push_slot]    <= update_r.wake.kind;
        named_r[push_slot]   <= update_r.wake.entry;
        older_r[push_slot]   <= valid_r;
        ahead_r[push_slot]   <= push_ahead;
        for (int i = 0; i < RQ_ENTRIES; i++) begin
          older_r[i][push_slot] <= 1'b0;
          ahead_r[i][push_slot] <= 1'b0;
        end
      end

      // A free slot loads the fields of the registered update in every cycle, so the
      // pushed slot holds them without the push select on their enables.
      for (int i = 0; i < RQ_ENTRIES; i++) begin
        if (free_r[i]) begin
          line_r[i]    <= update_r.req.line;
          id_r[i]      <= update_r.req.id;
          write_r[i]   <= update_write;
          line_op_r[i] <= update_line_op;
          release_r[i] <= update_release;
        end
      end

      free_count_r     <= free_count_r - RQ_CNT_W'(push) + RQ_CNT_W'(release_slot);
      offer_valid_r    <= offer_valid_nxt;
      offer_slot_r     <= offer_slot_nxt;
      offer_reserved_r <= offer_reserved_nxt;
      order_block_r    <= order_block_nxt;
      reserved_r       <= reserved_nxt;
      committed_r      <= committed_nxt;
      t2_group_r       <= i_lookup.group;
      returned_r       <= 2'(i_alloc_valid && i_alloc_reserved) + 2'(i_resv_drop);
    end
  end

  assign o_free = free_count_r - RQ_CNT_W'(push) + RQ_CNT_W'(release_slot);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_register_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) waiter_r == waiter && free_r == ~valid_r)
  else $error("bzm_fair: waiter or free copies differ from the slot state");

  logic [RQ_ENTRIES-1:0] flight_reserved_r;  // replaying with a reservation
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_reserved_r <= '0;
    end else begin
      if (take) begin
        flight_reserved_r[offer_slot_r] <= offer_reserved_r;
      end
      if (i_update.valid && i_update.replay) begin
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
      release_slot |-> valid_r[update_r.slot] && flight_r[update_r.slot])
  else $error("bzm_fair: slot %0d freed while not replaying", update_r.slot);

  a_rearm_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rearm |-> valid_r[update_r.slot] && flight_r[update_r.slot]
             && line_r[update_r.slot] == update_r.req.line && id_r[update_r.slot] == update_r.req.id)
  else
    $error(
      "bzm_fair: slot %0d re-armed while not replaying or with another request", update_r.slot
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
      32'(i_alloc_valid && i_alloc_reserved) + 32'(i_resv_drop) <= 32'(reserved))
  else $error("bzm_fair: reservation count underflows");

  a_reserved_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(reserved) <= 32'(i_mshr_free_count) + 32'(reserved_in_flight))
  else $error("bzm_fair: %0d reservations with %0d free entries", reserved, i_mshr_free_count);

  a_grant_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> $onehot(
    grant_pick
  ) && (grant_pick & ~waiter) == '0)
  else $error("bzm_fair: grant to a slot that does not wait for an entry");

  // A waiter leaves only by a grant, so a group chosen in one cycle still waits in the next.
  a_grant_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |waiter && !grant |=> |candidates)
  else $error("bzm_fair: waiters but the selected group has none");

  a_credited_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant && !grant_credited |-> (group_waits & credited) == '0)
  else $error("bzm_fair: group %0d granted ahead of a waiting group with credits", grant_group_r);

  // ADMISSION RULE
  logic [ENTRY_CNT_W:0] credit_sum_check;
  logic [ENTRY_CNT_W:0] committed_check;
  always_comb begin
    credit_sum_check = '0;
    for (int g = 0; g < GROUPS; g++) begin
      credit_sum_check = credit_sum_check + (ENTRY_CNT_W + 1)'(credits_r[g]);
    end
    committed_check = (ENTRY_CNT_W + 1)'(reserved) + (ENTRY_CNT_W + 1)'(credit_sum_r);
  end

  a_credit_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_sum_check == (ENTRY_CNT_W + 1)'(credit_sum_r)
      && (ENTRY_CNT_W + 1)'(committed) == committed_check)
  else $error("bzm_fair: credit sum %0d, credits %0d, committed %0d", credit_sum_r,
              credit_sum_check, committed);

  a_direct_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && !i_alloc_reserved |-> i_alloc_group == t2_group_r && !o_entry_waiters
      && (credited[i_alloc_group] ? i_mshr_free_count > reserved
          : (ENTRY_CNT_W + 1)'(i_mshr_free_count) > committed_check))
  else $error("bzm_fair: group %0d allocated beyond the admission rule", i_alloc_group);

  a_grant_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      grant |-> (grant_credited ? i_mshr_free_count > reserved
                 : (ENTRY_CNT_W + 1)'(i_mshr_free_count) > committed_check))
  else $error("bzm_fair: grant to group %0d beyond the admission rule", grant_group_r);

  a_one_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(grant && direct_use) && !(grant && direct_use_r))
  else $error("bzm_fair: a grant meets a direct allocation that uses a credit");

  a_credit_lapse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      period_end |=> credit_sum_r == '0 && credited_r == '0)
  else $error("bzm_fair: credits outlive their period");

  // CREDIT BOUNDS
  // credit_limit_r holds the credits each group received at the last application.
  logic [CREDIT_W-1:0] credit_limit_r[GROUPS];
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      if (!i_rst_n || period_end) begin
        credit_limit_r[g] <= '0;
      end else if (apply) begin
        credit_limit_r[g] <= credit_new_r[g];
      end
    end
  end

  a_apply_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apply |-> credit_sum_r == '0)
  else $error("bzm_fair: credits applied over unspent ones");

  for (genvar g = 0; g < GROUPS; g++) begin : g_credit_check
    logic [COUNT_W-1:0] deficit;
    assign deficit = threshold_r - snapshot_r[g];

    a_threshold_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_valid_r |-> threshold_r >= snapshot_r[g])
    else $error("bzm_fair: threshold %0d below the count %0d of group %0d", threshold_r,
                snapshot_r[g], g);

    a_credit_cap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credit_valid_r |-> COUNT_W'(credit_new_r[g]) <= deficit
        && credit_new_r[g] <= backlog_r[g]
        && (COUNT_W'(credit_new_r[g]) == deficit || credit_new_r[g] == backlog_r[g]))
    else $error("bzm_fair: group %0d receives %0d credits for deficit %0d and backlog %0d", g,
                credit_new_r[g], deficit, backlog_r[g]);

    a_credit_spent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        credits_r[g] <= credit_limit_r[g] && credited_r[g] == (credits_r[g] != '0))
    else $error("bzm_fair: group %0d holds %0d credits of %0d", g, credits_r[g],
                credit_limit_r[g]);
  end

  logic threshold_found;
  always_comb begin
    threshold_found = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      threshold_found |= threshold_r == snapshot_r[g];
    end
  end

  a_threshold_reached :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_valid_r |-> threshold_found)
  else $error("bzm_fair: threshold %0d is no group's count", threshold_r);

  c_credit_grant :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) grant_use);

  c_credit_direct :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) direct_use);

  // COVER POINTS
  c_credit_used_at_period_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) period_end && (grant_use || direct_use));
  c_credit_lapsed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) period_end && credited_r != '0);
  c_credit_earned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) apply && credit_total != '0);
  c_credit_earned_at_period_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      credit_valid_r && period_end && credit_total != '0);
  c_replay_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &valid_r);

  // SERVICE BOUND
  // A slot that can be offered is taken within REPLAY_BOUND cycles with i_replay_ready
  // high, whatever the other slots and T2 do.
  localparam int unsigned REPLAY_BOUND = RQ_ENTRIES + 1;
  localparam int unsigned REPLAY_WAIT_W = $clog2(REPLAY_BOUND + 2);

  logic [RQ_ENTRIES-1:0]    can_offer;
  logic [REPLAY_WAIT_W-1:0] offer_wait_r[RQ_ENTRIES];

  assign can_offer = valid_r & ~flight_r & wake_ok & ~blocked;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < RQ_ENTRIES; i++) begin
      if (!i_rst_n || !can_offer[i]) begin
        offer_wait_r[i] <= '0;
      end else if (i_replay_ready && 32'(offer_wait_r[i]) <= REPLAY_BOUND) begin
        offer_wait_r[i] <= offer_wait_r[i] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < RQ_ENTRIES; i++) begin : g_service_bound
    a_replay_service :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(offer_wait_r[i]) <= REPLAY_BOUND)
    else $error("bzm_fair: slot %0d ready for %0d replay cycles", i, offer_wait_r[i]);

    // Every pair of valid slots is ordered one way in age.
    logic [RQ_ENTRIES-1:0] older_valid;
    logic [RQ_ENTRIES-1:0] younger_valid;
    for (genvar j = 0; j < RQ_ENTRIES; j++) begin : g_pair
      assign older_valid[j]   = valid_r[j] && older_r[i][j];
      assign younger_valid[j] = valid_r[j] && older_r[j][i];
    end

    a_age_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[i] |-> !older_r[i][i] && (older_valid & younger_valid) == '0
        && (older_valid | younger_valid) == (valid_r & ~(RQ_ENTRIES'(1) << i)))
    else $error("bzm_fair: slot %0d has no strict age order", i);
  end
`endif

endmodule
