// Reference counts beside the fence engine: no fence answered early, none answered late.
module bzm_scope_check
  import bzm_pkg::*;
#(
  parameter int unsigned MODEL_REQUESTERS = REQUESTERS,  // requesters whose writes are counted
  parameter int unsigned ACK_BOUND        = 2 * FENCES + 2,  // ready cycles from completion to answer
  // a fence slot of the engine: state, acquire, id, tag, colour, error, count
  localparam int unsigned SLOT_BITS = 2 + 1 + REQ_ID_W + TXN_TAG_W + COLOUR_W + 1 + ENTRY_CNT_W
) (
  input logic                             i_clk,
  input logic                             i_rst_n,
  input logic                             i_wr_accept_valid,
  input logic          [    REQ_ID_W-1:0] i_wr_accept_id,
  input colour_t       [MODEL_REQUESTERS-1:0] o_colours,
  input logic                             i_wr_done_t2_valid,
  input write_done_t                      i_wr_done_t2,
  input logic                             i_wr_done_b_valid,
  input write_done_t                      i_wr_done_b,
  input logic                             i_t2_fence_valid,
  input fence_req_t                       i_t2_fence,
  input logic                             i_alloc_valid,
  input scope_e                           i_alloc_scope,
  input logic                             i_fill_done_valid,
  input fill_done_t                       i_fill_done,
  input fence_mark_t                      o_mark,
  input logic                             o_rsp_valid,
  input rsp_head_t                        o_rsp,
  input logic                             i_rsp_ready,
  input logic                             take_slot,
  input logic                             take_ack,
  input logic          [     FENCE_W-1:0] free_slot,
  input logic                             send_queue,
  input logic          [     FENCE_W-1:0] send_slot,
  input logic          [   SLOT_BITS-1:0] slot_bits[FENCES],
  input logic          [ ENTRY_CNT_W-1:0] pending_r[3],
  input logic                             lock_r,
  input logic                             lock_queue_r,
  input logic          [     FENCE_W-1:0] lock_slot_r,
  input logic          [             2:0] ack_count_r
);

  localparam int unsigned SCOPES = 3;
  localparam int unsigned MODEL_ID_W = MODEL_REQUESTERS > 1 ? $clog2(MODEL_REQUESTERS) : 1;
  localparam int unsigned WAIT_W = $clog2(ACK_BOUND + 2);

  // UNFILLED ENTRIES BY SCOPE
  // wider_r[s] counts the unfilled entries of scope s or wider.
  logic [ENTRY_CNT_W-1:0] wider_r[SCOPES];
  logic [ENTRY_CNT_W-1:0] covered;  // unfilled entries the fence at T2 counts

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SCOPES; s++) begin
        wider_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < SCOPES; s++) begin
        wider_r[s] <= wider_r[s] + ENTRY_CNT_W'(i_alloc_valid && i_alloc_scope >= scope_e'(s))
                    - ENTRY_CNT_W'(i_fill_done_valid && i_fill_done.scope >= scope_e'(s));
      end
    end
  end

  assign covered = o_mark.all ? wider_r[SCOPE_DIE] : wider_r[i_t2_fence.scope];

  // OUTSTANDING WRITES BY REQUESTER AND COLOUR
  logic [WCOUNT_W-1:0] writes_r[MODEL_REQUESTERS][COLOURS];

  function automatic logic modelled(input logic [REQ_ID_W-1:0] id);
    return 32'(id) < MODEL_REQUESTERS;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < MODEL_REQUESTERS; r++) begin
        for (int c = 0; c < COLOURS; c++) begin
          writes_r[r][c] <= '0;
        end
      end
    end else begin
      for (int r = 0; r < MODEL_REQUESTERS; r++) begin
        for (int c = 0; c < COLOURS; c++) begin
          writes_r[r][c] <= writes_r[r][c]
              + WCOUNT_W'(i_wr_accept_valid && i_wr_accept_id == REQ_ID_W'(r)
                          && o_colours[r] == COLOUR_W'(c))
              - WCOUNT_W'(i_wr_done_t2_valid && i_wr_done_t2.id == REQ_ID_W'(r)
                          && i_wr_done_t2.colour == COLOUR_W'(c))
              - WCOUNT_W'(i_wr_done_b_valid && i_wr_done_b.id == REQ_ID_W'(r)
                          && i_wr_done_b.colour == COLOUR_W'(c));
        end
      end
    end
  end

  // FENCES HOLDING A SLOT
  logic                   busy_r      [FENCES];
  logic                   acquire_r   [FENCES];
  logic [ENTRY_CNT_W-1:0] owed_r      [FENCES];  // counted entries still unfilled
  logic [ MODEL_ID_W-1:0] id_r        [FENCES];
  logic                   counted_r   [FENCES];  // a release whose writes are modelled
  colour_t                colour_r    [FENCES];
  logic [     WAIT_W-1:0] wait_r      [FENCES];  // ready cycles since the fence completed
  logic [    FENCES-1:0] complete;
  logic [    FENCES-1:0] sent;
  logic                   is_acquire;
  logic                   rsp_fire;
  logic                   rel_writes_zero;

  assign is_acquire = i_t2_fence.op == OP_ACQUIRE;
  assign rsp_fire   = o_rsp_valid && i_rsp_ready;
  assign rel_writes_zero = !modelled(i_t2_fence.id)
                        || writes_r[MODEL_ID_W'(i_t2_fence.id)][i_t2_fence.colour] == '0;

  always_comb begin
    for (int s = 0; s < FENCES; s++) begin
      sent[s] = rsp_fire && !send_queue && send_slot == FENCE_W'(s);
      if (acquire_r[s]) begin
        complete[s] = busy_r[s] && owed_r[s] == '0;
      end else begin
        complete[s] = busy_r[s] && counted_r[s] && writes_r[id_r[s]][colour_r[s]] == '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < FENCES; s++) begin
        busy_r[s] <= 1'b0;
        wait_r[s] <= '0;
      end
    end else begin
      for (int s = 0; s < FENCES; s++) begin
        owed_r[s] <= owed_r[s] - ENTRY_CNT_W'(i_fill_done_valid && i_fill_done.wait_mask[s]);
        if (sent[s]) begin
          busy_r[s] <= 1'b0;
        end
        if (take_slot && free_slot == FENCE_W'(s)) begin
          busy_r[s]    <= 1'b1;
          acquire_r[s] <= is_acquire;
          owed_r[s]    <= covered - ENTRY_CNT_W'(i_fill_done_valid && i_fill_done.wait_mask[s]);
          id_r[s]      <= MODEL_ID_W'(i_t2_fence.id);
          counted_r[s] <= modelled(i_t2_fence.id);
          colour_r[s]  <= i_t2_fence.colour;
        end
        if (!complete[s] || sent[s]) begin
          wait_r[s] <= '0;
        end else if (i_rsp_ready && wait_r[s] <= WAIT_W'(ACK_BOUND)) begin
          wait_r[s] <= wait_r[s] + 1'b1;
        end
      end
    end
  end

  // T2 QUEUE HEAD
  // Ready cycles the oldest acknowledgment given at T2 has waited to be sent.
  localparam int unsigned QUEUE_BOUND = 2;

  logic [WAIT_W-1:0] head_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || ack_count_r == '0 || (rsp_fire && send_queue)) begin
      head_wait_r <= '0;
    end else if (i_rsp_ready && head_wait_r <= WAIT_W'(QUEUE_BOUND)) begin
      head_wait_r <= head_wait_r + 1'b1;
    end
  end

  // PROPERTIES
  // An acknowledgment from the queue was decided at T2 with nothing to wait for.
  logic early_queue;
  logic [FENCES-1:0] early_slot;
  logic [FENCES-1:0] late_slot;

  assign early_queue = i_t2_fence_valid && take_ack
                    && (is_acquire ? covered != '0 : !rel_writes_zero);

  always_comb begin
    for (int s = 0; s < FENCES; s++) begin
      early_slot[s] = sent[s] && !complete[s];
      late_slot[s]  = 32'(wait_r[s]) > ACK_BOUND;
    end
  end

  // ENGINE STATE
  // The fields of each slot, and the invariants that make the acquire properties
  // inductive: the engine's slots and counts agree with the reference.
  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_WAIT = 2'd1;
  localparam logic [1:0] SLOT_DONE = 2'd2;

  logic [     1:0] slot_state[FENCES];
  logic            slot_acquire[FENCES];
  logic [ENTRY_CNT_W-1:0] slot_count[FENCES];
  logic [FENCES-1:0] slot_agrees;
  logic [FENCES-1:0] acquire_slots;
  logic [2:0]        pending_agrees;
  logic              lock_agrees;

  always_comb begin
    for (int s = 0; s < FENCES; s++) begin
      slot_state[s]   = slot_bits[s][SLOT_BITS-1-:2];
      slot_acquire[s] = slot_bits[s][SLOT_BITS-3];
      slot_count[s]   = slot_bits[s][ENTRY_CNT_W-1:0];
      acquire_slots[s] = acquire_r[s];
      slot_agrees[s]  = busy_r[s] == (slot_state[s] != SLOT_FREE)
                     && slot_state[s] != 2'd3
                     && (!busy_r[s] || acquire_r[s] == slot_acquire[s])
                     && (!(busy_r[s] && acquire_r[s] && slot_state[s] == SLOT_WAIT)
                         || (slot_count[s] == owed_r[s] && owed_r[s] != '0))
                     && (!(busy_r[s] && acquire_r[s] && slot_state[s] == SLOT_DONE)
                         || owed_r[s] == '0);
    end
    for (int s = 0; s < SCOPES; s++) begin
      pending_agrees[s] = pending_r[s] == wider_r[s];
    end
    lock_agrees = !lock_r || (lock_queue_r ? ack_count_r != '0
                                           : slot_state[lock_slot_r] == SLOT_DONE);
  end

`ifdef FORMAL
  // Each group of properties and its invariants is selected by its own define
  // (SCOPE_CHECK_ACQUIRE, SCOPE_CHECK_EARLY, SCOPE_CHECK_LATE). The late group
  // leans on the invariants of the other two, so the proof defines all three.
  always_comb begin
    if (i_rst_n) begin
`ifdef SCOPE_CHECK_EARLY
      p_queue_not_early : assert (!early_queue);
      p_slot_not_early : assert (early_slot == '0);
`endif
`ifdef SCOPE_CHECK_LATE
      p_slot_not_late : assert (late_slot == '0);
      p_queue_not_late : assert (32'(head_wait_r) <= QUEUE_BOUND);
`endif
`ifdef SCOPE_CHECK_ACQUIRE
      p_acquire_queue_not_early : assert (!(early_queue && is_acquire));
      p_acquire_slot_not_early : assert ((early_slot & acquire_slots) == '0);
      i_slot_agrees : assert (slot_agrees == '1);
      i_pending_agrees : assert (pending_agrees == '1);
      i_lock_agrees : assert (lock_agrees);
`endif
    end
  end
`else
  p_queue_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !early_queue)
  else $error("bzm_scope_check: fence of requester %0d answered at T2 with counted work left",
              i_t2_fence.id);

  p_queue_not_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(head_wait_r) <= QUEUE_BOUND)
  else $error("bzm_scope_check: T2 acknowledgment not sent within %0d ready cycles", QUEUE_BOUND);

  for (genvar s = 0; s < FENCES; s++) begin : g_slot
    p_slot_not_early :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !early_slot[s])
    else $error("bzm_scope_check: slot %0d answered with counted work left", s);

    p_slot_not_late :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !late_slot[s])
    else $error("bzm_scope_check: slot %0d not answered within %0d ready cycles", s, ACK_BOUND);
  end
`endif

endmodule
