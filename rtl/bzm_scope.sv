// Fence engine: release colours, acquire slots and the acquire epoch.
module bzm_scope
  import bzm_pkg::*;
#(
  parameter int unsigned REQUESTER_COUNT = REQUESTERS  // fewer only in proofs
) (
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic                                i_wr_accept_valid,
  input  logic          [       REQ_ID_W-1:0] i_wr_accept_id,
  input  logic                                i_rel_accept_valid,
  input  logic          [       REQ_ID_W-1:0] i_rel_accept_id,
  output colour_t       [REQUESTER_COUNT-1:0] o_colours,
  output logic          [REQUESTER_COUNT-1:0] o_rel_room,
  input  logic                                i_wr_done_t2_valid,
  input  write_done_t                         i_wr_done_t2,
  input  logic                                i_wr_done_b_valid,
  input  write_done_t                         i_wr_done_b,
  input  logic                                i_wr_done_drop_valid,
  input  write_done_t                         i_wr_done_drop,
  input  logic                                i_t2_fence_valid,
  input  fence_req_t                          i_t2_fence,
  output fence_result_t                       o_t2_fence_result,
  input  logic                                i_alloc_valid,
  input  scope_e                              i_alloc_scope,
  input  logic                                i_fill_done_valid,
  // The fill's entry and error are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  input  fill_done_t                          i_fill_done,
  /* verilator lint_on UNUSEDSIGNAL */
  output fence_mark_t                         o_close,
  output fence_mark_t                         o_mark,
  output logic          [        EPOCH_W-1:0] o_epoch,
  input  logic                                i_scrub_ok,
  output logic          [REQUESTER_COUNT-1:0] o_rel_pending,
  output logic                                o_slot_free,
  output logic          [                2:0] o_ack_free,     // free places of the T2 queue
  output logic          [                2:0] o_unfilled_zero,  // per scope, none of it or wider
  output logic                                o_rsp_valid,
  output rsp_head_t                           o_rsp,
  input  logic                                i_rsp_ready,
  output logic          [          FENCE_W:0] o_acq_waiting
);

  localparam int unsigned SCOPES = 3;
  localparam int unsigned ACK_DEPTH = 4;  // acknowledgments given at T2
  localparam int unsigned ACK_W = 2;
  localparam int unsigned ACK_CNT_W = 3;
  localparam int unsigned EVENT_COPIES = 4;  // copies of each registered write event

  typedef enum logic [1:0] {
    SLOT_FREE = 2'd0,
    SLOT_WAIT = 2'd1,
    SLOT_DONE = 2'd2   // acknowledgment ready to send
  } slot_state_e;

  typedef struct packed {
    slot_state_e            state;
    logic                   acquire;
    logic [REQ_ID_W-1:0]    id;
    logic [TXN_TAG_W-1:0]   tag;
    colour_t                colour;   // release: the colour it waits on
    logic                   error;
    logic [ENTRY_CNT_W-1:0] count;    // acquire: unfilled entries it waits on
  } slot_t;

  typedef struct packed {
    logic                valid;
    logic [REQ_ID_W-1:0] id;
    colour_t             colour;
  } write_event_t;

  // RELEASE COLOURS AND WRITE COUNTS
  colour_t colour_r[REQUESTER_COUNT];
  colour_t colour_nxt[REQUESTER_COUNT];
  logic [REL_CNT_W-1:0] rel_out_r[REQUESTER_COUNT];  // accepted and not yet answered
  logic [REL_CNT_W-1:0] rel_out_nxt[REQUESTER_COUNT];
  logic [REQUESTER_COUNT-1:0] rel_pending_r;  // passed T2 and not yet answered
  logic [REQUESTER_COUNT-1:0] rel_pending_nxt;
  logic rel_sent;
  // Each registered write event is decoded for every requester and colour, so it is
  // kept in copies, each of which serves a quarter of the requesters.
  (* keep *) write_event_t accept_r[EVENT_COPIES];  // counted in the cycle after the event
  (* keep *) write_event_t done_t2_r[EVENT_COPIES];
  (* keep *) write_event_t done_b_r[EVENT_COPIES];
  (* keep *) write_event_t done_drop_r[EVENT_COPIES];
  logic [WCOUNT_W-1:0] wcount_r[REQUESTER_COUNT][COLOURS];
  logic [WCOUNT_W-1:0] wcount_nxt[REQUESTER_COUNT][COLOURS];
  logic [COLOURS-1:0] werror_r[REQUESTER_COUNT];
  logic [COLOURS-1:0] wzero[REQUESTER_COUNT];
  logic [COLOURS-1:0] accept_hit[REQUESTER_COUNT];
  logic [COLOURS-1:0] done_t2_hit[REQUESTER_COUNT];
  logic [COLOURS-1:0] done_b_hit[REQUESTER_COUNT];
  logic [COLOURS-1:0] done_drop_hit[REQUESTER_COUNT];
  logic [COLOURS-1:0] werror_nxt[REQUESTER_COUNT];

  // UNFILLED ENTRY COUNTS
  // pending_r[s] counts the unfilled entries of scope s or wider.
  logic [ENTRY_CNT_W-1:0] pending_r[SCOPES];
  logic [ENTRY_CNT_W-1:0] pending_nxt[SCOPES];
  logic [ENTRY_CNT_W-1:0] pending_kept[SCOPES];  // after this cycle's fill alone
  logic [ENTRY_CNT_W-1:0] pending_grown[SCOPES];  // after the fill and an allocation
  logic [SCOPES-1:0] alloc_in_scope;
  logic [SCOPES-1:0] fill_in_scope;
  logic [EPOCH_W-1:0] epoch_r;
  logic [EPOCH_W-1:0] epoch_nxt;
  logic [EPOCH_W-1:0] epoch_inc_r;  // epoch_r + 1
  logic [EPOCH_W-1:0] epoch_inc_nxt;
  logic               epoch_advance;

  // FENCE SLOTS
  slot_t slot_r[FENCES];
  slot_t slot_nxt[FENCES];
  logic [FENCES-1:0] slot_free;
  logic [FENCES-1:0] slot_done;
  logic [FENCES-1:0] acq_wait;
  logic any_free;
  logic [FENCE_W-1:0] free_slot;

  // T2 ACKNOWLEDGMENT QUEUE
  rsp_head_t ack_q_r[ACK_DEPTH];
  logic [ACK_W-1:0] ack_head_r;
  logic [ACK_W-1:0] ack_tail_r;
  logic [ACK_CNT_W-1:0] ack_count_r;
  logic ack_room;
  logic ack_push;
  rsp_head_t ack_push_data;
  logic ack_pop;

  // RESPONSE SELECT
  logic lock_r;  // an offer waits for ready and must not change
  logic lock_queue_r;
  logic [FENCE_W-1:0] lock_slot_r;
  logic prefer_slot_r;
  logic [FENCE_W-1:0] rr_ptr_r;
  logic slot_any_done;
  logic [FENCE_W-1:0] rr_slot;
  logic send_queue;
  logic [FENCE_W-1:0] send_slot;
  logic rsp_fire;

  // T2 FENCE
  logic is_acquire;
  logic is_release;
  logic wide_acquire;
  logic all_entries;
  logic [ENTRY_CNT_W-1:0] wait_count;
  logic new_dec;
  colour_t rel_colour;
  logic rel_zero;
  logic take_slot;
  logic take_ack;
  logic accept;

  // FREE SLOT AND DONE SLOTS
  always_comb begin
    any_free  = 1'b0;
    free_slot = '0;
    for (int s = FENCES - 1; s >= 0; s--) begin
      slot_free[s] = slot_r[s].state == SLOT_FREE;
      slot_done[s] = slot_r[s].state == SLOT_DONE;
      acq_wait[s]  = slot_r[s].state == SLOT_WAIT && slot_r[s].acquire;
      if (slot_free[s]) begin
        any_free  = 1'b1;
        free_slot = FENCE_W'(s);
      end
    end
  end

  always_comb begin
    o_acq_waiting = '0;
    for (int s = 0; s < FENCES; s++) begin
      o_acq_waiting = o_acq_waiting + (FENCE_W + 1)'(acq_wait[s]);
    end
  end

  assign ack_room     = ack_count_r < ACK_CNT_W'(ACK_DEPTH);
  assign o_slot_free  = any_free && ack_room;
  assign o_ack_free   = 3'(ACK_CNT_W'(ACK_DEPTH) - ack_count_r);

  // T2 DECISION
  assign is_acquire   = i_t2_fence.op == OP_ACQUIRE;
  assign is_release   = i_t2_fence.op == OP_RELEASE;
  assign wide_acquire = i_t2_fence.scope != SCOPE_DIE;
  assign all_entries  = i_t2_fence.wait_all;
  assign rel_colour   = i_t2_fence.colour;
  assign rel_zero     = wzero[i_t2_fence.id][rel_colour];

  // The counts lag their events by a cycle, so a count is zero for the release
  // tests when it equals the net decrement of its registered events. That is
  // the next count being zero, without the adder in front of the slots.
  always_comb begin
    for (int r = 0; r < REQUESTER_COUNT; r++) begin
      for (int c = 0; c < COLOURS; c++) begin
        // The net decrement is one of five constants, so this stays a compare.
        wzero[r][c] = wcount_r[r][c] == WCOUNT_W'(WCOUNT_W'(done_t2_hit[r][c])
                    + WCOUNT_W'(done_b_hit[r][c]) + WCOUNT_W'(done_drop_hit[r][c])
                    - WCOUNT_W'(accept_hit[r][c]));
      end
    end
  end

  always_comb begin
    if (all_entries) begin
      wait_count = pending_r[SCOPE_DIE];
    end else begin
      case (i_t2_fence.scope)
        SCOPE_DEVICE: wait_count = pending_r[SCOPE_DEVICE];
        SCOPE_SYSTEM: wait_count = pending_r[SCOPE_SYSTEM];
        default:      wait_count = pending_r[SCOPE_DIE];
      endcase
    end
  end

  // A fill done in the marking cycle already carries the new slot's bit.
  assign new_dec = i_fill_done_valid && i_fill_done.wait_mask[free_slot];

  always_comb begin
    o_t2_fence_result.accept = 1'b0;
    o_t2_fence_result.wake   = WAKE_FENCE;
    take_slot                = 1'b0;
    take_ack                 = 1'b0;
    if (i_t2_fence_valid && is_acquire) begin
      if (wide_acquire && !i_scrub_ok) begin
        o_t2_fence_result.wake = WAKE_SCRUB;
      end else if (wait_count == '0) begin
        take_ack = ack_room;
      end else begin
        take_slot = any_free;
      end
    end else if (i_t2_fence_valid && is_release) begin
      if (rel_pending_r[i_t2_fence.id]) begin
        o_t2_fence_result.wake = WAKE_RELEASE;
      end else if (rel_zero) begin
        take_ack = ack_room;
      end else begin
        take_slot = any_free;
      end
    end
    accept                   = take_slot || take_ack;
    o_t2_fence_result.accept = accept;
  end

  always_comb begin
    o_close.valid = i_t2_fence_valid && is_acquire && accept;
    o_close.scope = i_t2_fence.scope;
    o_close.all   = all_entries;
    o_close.slot  = free_slot;
    o_mark        = o_close;
    o_mark.valid  = i_t2_fence_valid && is_acquire && take_slot;
  end

  // The incremented epoch is kept in a register, so the late acquire decision
  // only selects between two registers.
  assign epoch_advance = o_close.valid && wide_acquire;
  assign epoch_nxt     = epoch_advance ? epoch_inc_r : epoch_r;
  assign epoch_inc_nxt = epoch_advance ? epoch_inc_r + 1'b1 : epoch_inc_r;

  // T2 ACKNOWLEDGMENT
  always_comb begin
    ack_push            = take_ack;
    ack_push_data.op    = is_acquire ? RSP_ACQUIRE_ACK : RSP_RELEASE_ACK;
    ack_push_data.id    = i_t2_fence.id;
    ack_push_data.tag   = i_t2_fence.tag;
    ack_push_data.error = is_release && werror_r[i_t2_fence.id][rel_colour];
  end

  // UNFILLED ENTRY COUNTS
  // The allocation comes late from the T2 decision, so both sums are formed ahead of it
  // and it only selects one.
  always_comb begin
    for (int s = 0; s < SCOPES; s++) begin
      alloc_in_scope[s] = i_alloc_valid && i_alloc_scope >= scope_e'(s);
      fill_in_scope[s]  = i_fill_done_valid && i_fill_done.scope >= scope_e'(s);
      pending_kept[s]   = pending_r[s] - ENTRY_CNT_W'(fill_in_scope[s]);
      pending_grown[s]  = pending_r[s] + ENTRY_CNT_W'(1) - ENTRY_CNT_W'(fill_in_scope[s]);
      pending_nxt[s]    = alloc_in_scope[s] ? pending_grown[s] : pending_kept[s];
    end
  end

  // WRITE EVENTS
  // Accepts and completions reach the counters one cycle late, which keeps the
  // request port and the T2 decision off the counter adders. Only the valid bits
  // are reset.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < EVENT_COPIES; k++) begin
      accept_r[k].id        <= i_wr_accept_id;
      accept_r[k].colour    <= colour_r[i_wr_accept_id];
      done_t2_r[k].id       <= i_wr_done_t2.id;
      done_t2_r[k].colour   <= i_wr_done_t2.colour;
      done_b_r[k].id        <= i_wr_done_b.id;
      done_b_r[k].colour    <= i_wr_done_b.colour;
      done_drop_r[k].id     <= i_wr_done_drop.id;
      done_drop_r[k].colour <= i_wr_done_drop.colour;
      if (!i_rst_n) begin
        accept_r[k].valid    <= 1'b0;
        done_t2_r[k].valid   <= 1'b0;
        done_b_r[k].valid    <= 1'b0;
        done_drop_r[k].valid <= 1'b0;
      end else begin
        accept_r[k].valid    <= i_wr_accept_valid;
        done_t2_r[k].valid   <= i_wr_done_t2_valid;
        done_b_r[k].valid    <= i_wr_done_b_valid;
        done_drop_r[k].valid <= i_wr_done_drop_valid;
      end
    end
  end

  function automatic logic event_hit(input write_event_t write_event,
                                     input logic [REQ_ID_W-1:0] id, input colour_t colour);
    return write_event.valid && write_event.id == id && write_event.colour == colour;
  endfunction

  always_comb begin
    for (int r = 0; r < REQUESTER_COUNT; r++) begin
      for (int c = 0; c < COLOURS; c++) begin
        accept_hit[r][c]    = event_hit(accept_r[r*EVENT_COPIES/REQUESTER_COUNT], REQ_ID_W'(r),
                                        COLOUR_W'(c));
        done_t2_hit[r][c]   = event_hit(done_t2_r[r*EVENT_COPIES/REQUESTER_COUNT], REQ_ID_W'(r),
                                        COLOUR_W'(c));
        done_b_hit[r][c]    = event_hit(done_b_r[r*EVENT_COPIES/REQUESTER_COUNT], REQ_ID_W'(r),
                                        COLOUR_W'(c));
        done_drop_hit[r][c] = event_hit(done_drop_r[r*EVENT_COPIES/REQUESTER_COUNT], REQ_ID_W'(r),
                                        COLOUR_W'(c));
      end
    end
  end

  // COLOURS, WRITE COUNTS AND RELEASES
  assign rel_sent = rsp_fire && o_rsp.op == RSP_RELEASE_ACK;

  always_comb begin
    colour_nxt      = colour_r;
    rel_pending_nxt = rel_pending_r;
    werror_nxt      = werror_r;
    for (int r = 0; r < REQUESTER_COUNT; r++) begin
      for (int c = 0; c < COLOURS; c++) begin
        wcount_nxt[r][c] = wcount_r[r][c] + WCOUNT_W'(accept_hit[r][c])
                         - WCOUNT_W'(done_t2_hit[r][c]) - WCOUNT_W'(done_b_hit[r][c])
                         - WCOUNT_W'(done_drop_hit[r][c]);
      end
      rel_out_nxt[r] = rel_out_r[r]
          + REL_CNT_W'(i_rel_accept_valid && i_rel_accept_id == REQ_ID_W'(r))
          - REL_CNT_W'(rel_sent && o_rsp.id == REQ_ID_W'(r));
    end

    // release accepted at the port
    if (i_rel_accept_valid) begin
      colour_nxt[i_rel_accept_id] = colour_r[i_rel_accept_id] + 1'b1;
    end

    // release taken at T2
    if (i_t2_fence_valid && is_release && accept) begin
      rel_pending_nxt[i_t2_fence.id] = 1'b1;
      if (take_ack) begin
        werror_nxt[i_t2_fence.id][rel_colour] = 1'b0;
      end
    end

    // releases that finish waiting
    for (int s = 0; s < FENCES; s++) begin
      if (slot_r[s].state == SLOT_WAIT && !slot_r[s].acquire
          && wzero[slot_r[s].id][slot_r[s].colour]) begin
        werror_nxt[slot_r[s].id][slot_r[s].colour] = 1'b0;
      end
    end

    // sent release acknowledgments
    // An immediate acknowledgment also holds the requester's next release, so
    // two releases of one requester can never be answered out of order.
    if (rel_sent) begin
      rel_pending_nxt[o_rsp.id] = 1'b0;
    end

    // write errors, after the clears
    if (i_wr_done_t2_valid && i_wr_done_t2.error) begin
      werror_nxt[i_wr_done_t2.id][i_wr_done_t2.colour] = 1'b1;
    end
    if (i_wr_done_b_valid && i_wr_done_b.error) begin
      werror_nxt[i_wr_done_b.id][i_wr_done_b.colour] = 1'b1;
    end
    if (i_wr_done_drop_valid && i_wr_done_drop.error) begin
      werror_nxt[i_wr_done_drop.id][i_wr_done_drop.colour] = 1'b1;
    end
  end

  // SLOT UPDATE
  always_comb begin
    for (int s = 0; s < FENCES; s++) begin
      slot_nxt[s] = slot_r[s];
      case (slot_r[s].state)
        SLOT_WAIT: begin
          if (slot_r[s].acquire) begin
            slot_nxt[s].count = slot_r[s].count
                              - ENTRY_CNT_W'(i_fill_done_valid && i_fill_done.wait_mask[s]);
            if (slot_nxt[s].count == '0) begin
              slot_nxt[s].state = SLOT_DONE;
            end
          end else if (wzero[slot_r[s].id][slot_r[s].colour]) begin
            slot_nxt[s].state = SLOT_DONE;
            slot_nxt[s].error = werror_r[slot_r[s].id][slot_r[s].colour];
          end
        end
        SLOT_DONE: begin
          if (rsp_fire && !send_queue && send_slot == FENCE_W'(s)) begin
            slot_nxt[s].state = SLOT_FREE;
          end
        end
        default: begin
          if (take_slot && free_slot == FENCE_W'(s)) begin
            slot_nxt[s].state   = SLOT_WAIT;
            slot_nxt[s].acquire = is_acquire;
            slot_nxt[s].id      = i_t2_fence.id;
            slot_nxt[s].tag     = i_t2_fence.tag;
            slot_nxt[s].colour  = rel_colour;
            slot_nxt[s].error   = 1'b0;
            slot_nxt[s].count   = wait_count - ENTRY_CNT_W'(is_acquire && new_dec);
            if (is_acquire && slot_nxt[s].count == '0) begin
              slot_nxt[s].state = SLOT_DONE;
            end
          end
        end
      endcase
    end
  end

  // RESPONSE SELECT
  always_comb begin
    slot_any_done = 1'b0;
    rr_slot       = '0;
    for (int k = FENCES - 1; k >= 0; k--) begin
      if (slot_done[FENCE_W'(rr_ptr_r+FENCE_W'(k))]) begin
        slot_any_done = 1'b1;
        rr_slot       = rr_ptr_r + FENCE_W'(k);
      end
    end

    if (lock_r) begin
      send_queue = lock_queue_r;
      send_slot  = lock_slot_r;
    end else begin
      send_queue = ack_count_r != '0 && (!slot_any_done || !prefer_slot_r);
      send_slot  = rr_slot;
    end

    o_rsp_valid = ack_count_r != '0 || slot_any_done;
    if (send_queue) begin
      o_rsp = ack_q_r[ack_head_r];
    end else begin
      o_rsp.op    = slot_r[send_slot].acquire ? RSP_ACQUIRE_ACK : RSP_RELEASE_ACK;
      o_rsp.id    = slot_r[send_slot].id;
      o_rsp.tag   = slot_r[send_slot].tag;
      o_rsp.error = slot_r[send_slot].error;
    end
  end

  assign rsp_fire = o_rsp_valid && i_rsp_ready;
  assign ack_pop  = rsp_fire && send_queue;

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_pending_r <= '0;
      epoch_r       <= '0;
      epoch_inc_r   <= EPOCH_W'(1);
      ack_head_r    <= '0;
      ack_tail_r    <= '0;
      ack_count_r   <= '0;
      lock_r        <= 1'b0;
      lock_queue_r  <= 1'b0;
      lock_slot_r   <= '0;
      prefer_slot_r <= 1'b0;
      rr_ptr_r      <= '0;
      for (int r = 0; r < REQUESTER_COUNT; r++) begin
        colour_r[r]  <= '0;
        rel_out_r[r] <= '0;
        werror_r[r]  <= '0;
        for (int c = 0; c < COLOURS; c++) begin
          wcount_r[r][c] <= '0;
        end
      end
      for (int s = 0; s < SCOPES; s++) begin
        pending_r[s] <= '0;
      end
      for (int s = 0; s < FENCES; s++) begin
        slot_r[s] <= '0;
      end
    end else begin
      colour_r      <= colour_nxt;
      rel_out_r     <= rel_out_nxt;
      rel_pending_r <= rel_pending_nxt;
      epoch_r       <= epoch_nxt;
      epoch_inc_r   <= epoch_inc_nxt;
      werror_r      <= werror_nxt;
      wcount_r      <= wcount_nxt;
      pending_r     <= pending_nxt;
      slot_r        <= slot_nxt;

      if (ack_push) begin
        ack_tail_r <= ack_tail_r + 1'b1;
      end
      if (ack_pop) begin
        ack_head_r <= ack_head_r + 1'b1;
      end
      ack_count_r  <= ack_count_r + ACK_CNT_W'(ack_push) - ACK_CNT_W'(ack_pop);

      lock_r       <= o_rsp_valid && !i_rsp_ready;
      lock_queue_r <= send_queue;
      lock_slot_r  <= send_slot;
      if (rsp_fire) begin
        prefer_slot_r <= send_queue;
        if (!send_queue) begin
          rr_ptr_r <= send_slot + 1'b1;
        end
      end
    end
  end

  // Queue payload needs no reset because the count guards every read.
  always_ff @(posedge i_clk) begin
    if (ack_push) begin
      ack_q_r[ack_tail_r] <= ack_push_data;
    end
  end

  always_comb begin
    for (int r = 0; r < REQUESTER_COUNT; r++) begin
      o_colours[r]  = colour_r[r];
      o_rel_room[r] = rel_out_r[r] != REL_CNT_W'(COLOURS - 1);
    end
  end

  assign o_rel_pending = rel_pending_r;
  assign o_epoch       = epoch_r;

  always_comb begin
    for (int s = 0; s < SCOPES; s++) begin
      o_unfilled_zero[s] = pending_r[s] == '0;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [FENCES-1:0] sent_slot;
  always_comb begin
    for (int s = 0; s < FENCES; s++) begin
      sent_slot[s] = rsp_fire && !send_queue && send_slot == FENCE_W'(s);
    end
  end

  for (genvar r = 0; r < REQUESTER_COUNT; r++) begin : g_wcount_check
    for (genvar c = 0; c < COLOURS; c++) begin : g_colour
      a_no_underflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          32'(done_t2_hit[r][c]) + 32'(done_b_hit[r][c]) + 32'(done_drop_hit[r][c])
          <= 32'(wcount_r[r][c]))
      else $error("bzm_scope: write count of requester %0d colour %0d underflows", r, c);

      a_no_overflow :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(accept_hit[r][c] && wcount_r[r][c] == '1))
      else $error("bzm_scope: write count of requester %0d colour %0d overflows", r, c);
    end

    a_rel_pending_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_pending_r[r] |-> rel_out_r[r] != '0)
    else $error("bzm_scope: requester %0d has a release at T2 that was never accepted", r);
  end

  for (genvar k = 1; k < EVENT_COPIES; k++) begin : g_event_copies
    a_event_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        accept_r[k] == accept_r[0] && done_t2_r[k] == done_t2_r[0] && done_b_r[k] == done_b_r[0] &&
        done_drop_r[k] == done_drop_r[0])
    else $error("bzm_scope: copies of the registered write events differ");
  end

  // A fourth release would take a colour that an unanswered release still waits on.
  a_rel_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rel_accept_valid |-> rel_out_r[i_rel_accept_id] < REL_CNT_W'(COLOURS - 1))
  else $error("bzm_scope: release of requester %0d accepted without room", i_rel_accept_id);

  a_rel_answer_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_sent |-> rel_out_r[o_rsp.id] != '0)
  else $error("bzm_scope: release of requester %0d answered but never accepted", o_rsp.id);

  a_one_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_accept_valid && i_rel_accept_valid))
  else $error("bzm_scope: write and release accepted in one cycle");

  a_rel_old_colour :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t2_fence_valid && is_release |->
      rel_out_r[i_t2_fence.id] != '0 && i_t2_fence.colour != colour_r[i_t2_fence.id])
  else $error("bzm_scope: release of requester %0d at T2 holds the current colour", i_t2_fence.id);

  for (genvar s = 0; s < SCOPES; s++) begin : g_pending_check
    a_pending_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        fill_in_scope[s] && !alloc_in_scope[s] |-> pending_r[s] != '0)
    else $error("bzm_scope: unfilled count of scope %0d underflows", s);

    a_pending_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[s] <= ENTRY_CNT_W'(ENTRIES))
    else $error("bzm_scope: more unfilled entries than entries");
  end

  for (genvar s = 0; s < FENCES; s++) begin : g_slot_check
    a_count_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_fill_done_valid && i_fill_done.wait_mask[s] && !(o_mark.valid && o_mark.slot == FENCE_W'(s))
        |-> slot_r[s].state == SLOT_WAIT && slot_r[s].acquire && slot_r[s].count != '0)
    else $error("bzm_scope: fill decrements slot %0d that is not waiting", s);

    a_one_ack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sent_slot[s] |-> slot_r[s].state == SLOT_DONE ##1 slot_r[s].state == SLOT_FREE)
    else $error("bzm_scope: slot %0d acknowledged twice", s);

    a_ack_needs_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        slot_r[s].state == SLOT_DONE && !sent_slot[s] |=> slot_r[s].state == SLOT_DONE)
    else $error("bzm_scope: slot %0d lost its acknowledgment", s);
  end

  a_ack_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ack_push |-> ack_count_r < ACK_CNT_W'(ACK_DEPTH))
  else $error("bzm_scope: acknowledgment queue overflows");

  a_slot_taken_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_slot |-> slot_free[free_slot])
  else $error("bzm_scope: fence slot taken twice");

  a_same_cycle_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark.valid && i_fill_done_valid |->
      i_fill_done.wait_mask[o_mark.slot] == (o_mark.all || i_fill_done.scope >= o_mark.scope))
  else $error("bzm_scope: fill in the marking cycle does not carry the new slot");

  a_fence_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t2_fence_valid |-> (is_acquire || is_release) && i_t2_fence.scope != 2'd3)
  else $error("bzm_scope: fence with a bad op or scope");

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ))
  else $error("bzm_scope: acknowledgment changed while waiting");

  a_alloc_scope :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> i_alloc_scope != 2'd3)
  else $error("bzm_scope: allocation with a reserved scope");

  a_epoch_inc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) epoch_inc_r == epoch_r + 1'b1)
  else $error("bzm_scope: incremented epoch out of step");

  // COVER POINTS
  logic acquire_ordered;
  logic [FENCES-1:0] release_by_b;

  assign acquire_ordered = i_t2_fence_valid && is_acquire && accept;

  always_comb begin
    for (int s = 0; s < FENCES; s++) begin
      release_by_b[s] = slot_r[s].state == SLOT_WAIT && !slot_r[s].acquire
                      && done_b_hit[slot_r[s].id][slot_r[s].colour]
                      && wzero[slot_r[s].id][slot_r[s].colour];
    end
  end

  c_acquire_at_t2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acquire_ordered && take_ack);
  c_acquire_in_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) acquire_ordered && take_slot);
  c_release_at_t2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t2_fence_valid && is_release && take_ack);
  c_release_in_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t2_fence_valid && is_release && take_slot);
  c_release_waits_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t2_fence_valid && is_release && o_t2_fence_result.wake == WAKE_RELEASE && !accept);
  c_acquire_fill_before :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      acquire_ordered && $past(i_fill_done_valid)
      && (all_entries || $past(i_fill_done.scope) >= i_t2_fence.scope));
  c_acquire_fill_same :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      acquire_ordered && i_fill_done_valid
      && (all_entries || i_fill_done.scope >= i_t2_fence.scope));
  c_acquire_fill_after :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      $past(o_mark.valid) && i_fill_done_valid && i_fill_done.wait_mask[$past(o_mark.slot)]);
  c_acquire_past_narrow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      acquire_ordered && take_ack && wide_acquire && !all_entries
      && pending_r[SCOPE_DIE] != pending_r[i_t2_fence.scope]);
  c_acquire_conservative_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark.valid && all_entries && wait_count != pending_r[i_t2_fence.scope]);
  c_fence_slots_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slot_free == '0);
  c_fence_waits_slot :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t2_fence_valid && !any_free && !accept);
  c_release_done_by_b :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) release_by_b != '0);
  c_release_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      rsp_fire && o_rsp.op == RSP_RELEASE_ACK && o_rsp.error);
  c_epoch_wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) epoch_advance && epoch_r == '1);

  // ANSWER BOUND
  // A done slot is answered within ACK_BOUND cycles with i_rsp_ready high, and the
  // head of the T2 queue within two.
  localparam int unsigned ACK_BOUND = 2 * FENCES + 2;
  localparam int unsigned ACK_WAIT_W = $clog2(ACK_BOUND + 2);

  logic [ACK_WAIT_W-1:0] done_wait_r[FENCES];
  logic [ACK_WAIT_W-1:0] head_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait_r <= '0;
      for (int s = 0; s < FENCES; s++) begin
        done_wait_r[s] <= '0;
      end
    end else begin
      if (ack_count_r == '0 || ack_pop) begin
        head_wait_r <= '0;
      end else if (i_rsp_ready && 32'(head_wait_r) <= ACK_BOUND) begin
        head_wait_r <= head_wait_r + 1'b1;
      end
      for (int s = 0; s < FENCES; s++) begin
        if (!slot_done[s] || sent_slot[s]) begin
          done_wait_r[s] <= '0;
        end else if (i_rsp_ready && 32'(done_wait_r[s]) <= ACK_BOUND) begin
          done_wait_r[s] <= done_wait_r[s] + 1'b1;
        end
      end
    end
  end

  a_queue_answer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_wait_r <= ACK_WAIT_W'(2))
  else $error("bzm_scope: T2 acknowledgment waits %0d ready cycles", head_wait_r);

  for (genvar s = 0; s < FENCES; s++) begin : g_answer_bound
    a_slot_answer_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(done_wait_r[s]) <= ACK_BOUND)
    else $error("bzm_scope: slot %0d done and unanswered for %0d ready cycles", s,
                done_wait_r[s]);
  end
`endif

endmodule
