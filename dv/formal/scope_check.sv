// Reference counts beside the fence engine: no fence answered early, none answered late.
module bzm_scope_check
  import bzm_pkg::*;
#(
  parameter int unsigned MODEL_REQUESTERS = REQUESTERS,  // requesters whose writes are counted
  parameter int unsigned ACK_BOUND        = 2 * FENCES + 2  // ready cycles from completion to answer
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
  input logic          [     FENCE_W-1:0] send_slot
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

`ifdef FORMAL
  // The proof checks the early and the late properties in separate runs, to
  // different depths (SCOPE_CHECK_EARLY or SCOPE_CHECK_LATE).
  always_comb begin
    if (i_rst_n) begin
`ifdef SCOPE_CHECK_EARLY
      p_queue_not_early : assert (!early_queue);
      p_slot_not_early : assert (early_slot == '0);
`endif
`ifdef SCOPE_CHECK_LATE
      p_slot_not_late : assert (late_slot == '0);
`endif
    end
  end
`else
  p_queue_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !early_queue)
  else $error("bzm_scope_check: fence of requester %0d answered at T2 with counted work left",
              i_t2_fence.id);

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
