// Two-place staging register of the request port, with a registered ready.
module bzm_req_port
  import bzm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REQUEST PORT
    input  logic                  i_req_valid,
    output logic                  o_req_ready,
    input  logic [           2:0] i_req_op,
    input  logic [           1:0] i_req_scope,
    input  logic [    ADDR_W-1:0] i_req_addr,
    input  logic [    MASK_W-1:0] i_req_mask,
    input  logic [CHUNK_BITS-1:0] i_req_data,
    input  logic [  REQ_ID_W-1:0] i_req_id,
    input  logic [ TXN_TAG_W-1:0] i_req_tag,

    // ACCEPTANCE STATE
    input  region_t     [REGIONS-1:0] i_regions,
    input  policy_e                   i_default_policy,
    input  merge_mode_e               i_merge_mode,
    input  logic        [        2:0] i_unfilled_zero,   // per scope, no unfilled entry of it or wider
    input  logic                      i_scrub_ok,        // no scrubber visit is overdue
    input  logic                      i_drain_gen,       // clean walk generation of new writes
    input  logic                      i_walk_done,       // the tag clear walk is over
    output logic                      o_write_accept,    // a write is accepted, for the drain

    // STAGED REQUEST
    output logic                  o_valid,
    input  logic                  i_ready,
    output req_t                  o_req,
    output logic [CHUNK_BITS-1:0] o_data,
    output logic                  o_clear            // an acquire whose wait is empty now
);

  localparam int unsigned PLACES = 2;

  // STATE
  logic [    PLACES-1:0] valid_r;
  logic [    PLACES-1:0] valid_nxt;
  logic                  old_r;  // place of the older request
  logic                  old_nxt;
  logic                  room_r;
  req_t [    PLACES-1:0] req_r;
  logic [CHUNK_BITS-1:0] data_r                               [PLACES];

  // ACCEPTANCE
  logic                  accept;
  logic                  free;
  logic                  bad;
  req_t                  port_req;

  // STAGE OUTPUT
  logic                  young;
  logic                  old_clear;
  logic                  young_clear;
  logic                  pass;
  logic                  pick;
  logic                  take;

  // ACCEPT
  assign o_req_ready = room_r;
  assign accept = i_req_valid && room_r;
  assign free = valid_r[0];

  assign bad = i_req_op > OP_DROP || i_req_scope == 2'd3 ||
               ((i_req_op == OP_READ || i_req_op == OP_WRITE || i_req_op == OP_DROP) &&
                i_req_mask == '0);

  // The policy, merge mode and drain generation are those of the acceptance cycle, so
  // register writes keep their timing against the port whatever the request waits here.
  always_comb begin
    port_req = '0;
    port_req.op = i_req_op;
    port_req.scope = scope_e'(i_req_scope);
    port_req.line = i_req_addr[ADDR_W-1:OFFSET_W];
    port_req.half = i_req_addr[OFFSET_W-1];
    port_req.mask = i_req_mask;
    port_req.id = i_req_id;
    port_req.tag = i_req_tag;
    port_req.policy =
        region_policy(i_regions, i_default_policy, i_req_addr[ADDR_W-1:REGION_GRAIN_W]);
    port_req.bad = bad;
    port_req.drain_gen = i_drain_gen;
    port_req.wait_all = i_merge_mode == MODE_CONSERVATIVE || i_merge_mode == merge_mode_e'(2'd3);
  end

  assign o_write_accept = accept && i_req_op == OP_WRITE && !bad;

  // PICK
  // Requests leave in acceptance order, except that an acquire overtakes a request
  // ahead of it that is not an acquire. That request has had no effect yet, and an
  // acquire kept behind one that waits would miss its answer time. For the same
  // reason an acquire whose wait is empty overtakes an acquire whose wait is not.
  function automatic logic acquire_clear(input logic [2:0] op, input scope_e scope, input logic wait_all,
                                         input logic is_bad, input logic [2:0] zero, input logic scrub_ok);
    logic wait_zero;
    wait_zero = zero[SCOPE_DIE];
    if (!wait_all && scope == SCOPE_DEVICE) begin
      wait_zero = zero[SCOPE_DEVICE];
    end else if (!wait_all && scope == SCOPE_SYSTEM) begin
      wait_zero = zero[SCOPE_SYSTEM];
    end
    return op == OP_ACQUIRE && !is_bad && wait_zero && (scope == SCOPE_DIE || scrub_ok);
  endfunction

  assign young = !old_r;
  assign old_clear = acquire_clear(req_r[old_r].op, req_r[old_r].scope, req_r[old_r].wait_all, req_r[old_r].bad,
                                   i_unfilled_zero, i_scrub_ok);
  assign young_clear = acquire_clear(req_r[young].op, req_r[young].scope, req_r[young].wait_all,
                                     req_r[young].bad, i_unfilled_zero, i_scrub_ok);
  assign pass = valid_r[young] && req_r[young].op == OP_ACQUIRE
             && (req_r[old_r].op != OP_ACQUIRE || young_clear && !old_clear);
  assign pick = pass ? young : old_r;
  assign o_clear = pass ? young_clear : old_clear;
  assign o_valid = |valid_r;
  assign o_req = req_r[pick];
  assign o_data = data_r[pick];
  assign take = o_valid && i_ready;

  // PLACES
  always_comb begin
    valid_nxt = valid_r;
    if (take) begin
      valid_nxt[pick] = 1'b0;
    end
    if (accept) begin
      valid_nxt[free] = 1'b1;
    end
  end

  always_comb begin
    if (valid_r[old_r] && !(take && pick == old_r)) begin
      old_nxt = old_r;
    end else if (valid_r[young] && !(take && pick == young)) begin
      old_nxt = young;
    end else begin
      old_nxt = free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      old_r   <= 1'b0;
      room_r  <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
      old_r   <= old_nxt;
      room_r  <= i_walk_done && !(&valid_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      req_r[free]  <= port_req;
      data_r[free] <= i_req_data;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req_op
  ) && $stable(
      i_req_scope
  ) && $stable(
      i_req_addr
  ) && $stable(
      i_req_mask
  ) && $stable(
      i_req_data
  ) && $stable(
      i_req_id
  ) && $stable(
      i_req_tag
  ))
  else $error("bzm_req_port: request withdrawn or changed before it was accepted");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !valid_r[free])
  else $error("bzm_req_port: request accepted with both places full");
  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_ready |-> !(&valid_r) && i_walk_done)
  else $error("bzm_req_port: ready with no room or during the tag clear walk");
  a_old_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> valid_r[old_r])
  else $error("bzm_req_port: the older place is empty while a request waits");
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take && pick != old_r |-> o_req.op == OP_ACQUIRE)
  else $error("bzm_req_port: a request other than an acquire left out of order");
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &valid_r);
  c_acquire_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && pass);
  c_clear_acquire_passes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && pass && req_r[old_r].op == OP_ACQUIRE);
  c_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) accept ##1 accept);
`endif

endmodule
