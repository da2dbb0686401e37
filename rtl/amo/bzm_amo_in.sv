// Request stage of the atomic unit: two places, decode, checks, placement and release parts.
module bzm_amo_in
  import bzm_amo_pkg::*;
#(
    parameter int unsigned AMO_OWN_ID = OWN_ID_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // UPSTREAM REQUEST
    input  logic                  i_req_valid,
    output logic                  o_req_ready,
    input  logic [           2:0] i_req_op,
    input  logic [           1:0] i_req_scope,
    input  logic [    ADDR_W-1:0] i_req_addr,
    input  logic [    MASK_W-1:0] i_req_mask,
    input  logic [CHUNK_BITS-1:0] i_req_data,
    input  logic [CHUNK_BITS-1:0] i_req_cmp,
    input  logic [           3:0] i_req_amo_op,
    input  logic [           2:0] i_req_amo_type,
    input  logic [           1:0] i_req_sem,
    input  logic [  REQ_ID_W-1:0] i_req_id,
    input  logic [ TXN_TAG_W-1:0] i_req_tag,

    // REGISTERS
    input logic                                    i_enable,
    input bzm_pkg::region_t [bzm_pkg::REGIONS-1:0] i_regions,
    input bzm_pkg::policy_e                        i_default_policy,

    // DECODED REQUEST TO I2
    output logic     o_dec_valid,
    input  logic     i_dec_ready,
    output amo_req_t o_dec,

    // REFUSED REQUESTS
    output logic o_err_valid,
    input  logic i_err_ready,
    output rsp_t o_err,

    // RELEASE PARTS
    output logic                    o_fence_valid,
    input  logic                    i_fence_ready,
    output fence_t                  o_fence,
    input  logic                    i_fence_done_valid,
    input  logic                    i_fence_done_error,
    output logic                    o_flush_valid,
    input  logic                    i_flush_ready,
    input  logic                    i_flush_done,
    input  logic   [REQUESTERS-1:0] i_held_ids,
    input  logic   [REQUESTERS-1:0] i_far_busy_ids,
    input  logic   [REQUESTERS-1:0] i_rel_room,

    // EVENTS
    output logic o_evt_refused,
    output logic o_evt_reduce,
    output logic o_evt_rel_error
);

  localparam int unsigned PLACES = 2;
  localparam logic [REQ_ID_W-1:0] OWN_ID = REQ_ID_W'(AMO_OWN_ID);

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_DRAIN,  // earlier held requests and far atomics of the requester
    STEP_RELEASE,  // release with the requester's id
    STEP_RELEASE_WAIT,
    STEP_FLUSH,  // write non-write-back entries
    STEP_FLUSH_WAIT,
    STEP_OWN,  // release under the unit's own id
    STEP_OWN_WAIT,
    STEP_DONE
  } step_e;

  // one staged request with what its head handling needs
  typedef struct packed {
    amo_req_t         req;
    logic             release_part;
    bzm_pkg::rsp_op_e rsp_op;        // its own response op, for refusals
  } staged_t;

  // STAGE
  logic             [PLACES-1:0] valid_r;
  logic             [PLACES-1:0] valid_nxt;
  logic                          room_r;
  staged_t                       staged_r                                        [PLACES];

  // ACCEPTANCE
  logic                          accept;
  logic                          free;  // place that takes an accepted request
  logic                          shift;
  staged_t                       port_staged;
  logic                          is_amo;
  logic                          refused;
  logic                          lanes_whole;
  logic                          amo_malformed;
  bzm_pkg::policy_e              policy;
  logic                          place_local;

  // HEAD
  logic                          head_valid;
  staged_t                       head;
  logic                          head_wide;
  logic                          head_atomic;
  logic                          take;

  // RELEASE PART
  step_e                         step_r;
  step_e                         step_nxt;
  logic                          part_error_r;  // the requester's release failed
  logic                          part_error_nxt;
  logic                          own_error_r;  // the unit's own release failed
  logic                          own_error_nxt;
  logic                          drained;
  logic                          plain_die;  // plain DIE release, step 1 only

  // DECODE CHECKS
  always_comb begin
    lanes_whole = 1'b1;
    if (is_wide_type(i_req_amo_type)) begin
      for (int p = 0; p < PAIRS; p++) begin
        if (i_req_mask[8*p+:8] != '0 && i_req_mask[8*p+:8] != '1) begin
          lanes_whole = 1'b0;
        end
      end
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (i_req_mask[4*l+:4] != '0 && i_req_mask[4*l+:4] != '1) begin
          lanes_whole = 1'b0;
        end
      end
    end
  end

  assign is_amo = i_req_op == REQ_ATOMIC || i_req_op == REQ_REDUCE;

  assign amo_malformed = !i_enable || i_req_amo_op > AMO_CAS || i_req_amo_type > TYPE_F32 ||
                         (i_req_amo_type == TYPE_F32 && i_req_amo_op != AMO_ADD) ||
                         (i_req_op == REQ_REDUCE &&
                          (i_req_amo_op == AMO_EXCH || i_req_amo_op == AMO_CAS)) ||
                         i_req_scope == 2'd3 || i_req_mask == '0 || !lanes_whole;

  assign refused = i_req_id == OWN_ID || i_req_op == REQ_UNKNOWN || (is_amo && amo_malformed);

  // PLACEMENT
  // The policy is that of the acceptance cycle, as at the slice, so a region write
  // keeps its timing against the port whatever the request waits here.
  assign policy = bzm_pkg::region_policy(
      i_regions, i_default_policy, i_req_addr[ADDR_W-1:bzm_pkg::REGION_GRAIN_W]
  );
  assign place_local = policy == bzm_pkg::POLICY_WB ||
                       (i_req_scope == bzm_pkg::SCOPE_DIE && policy != bzm_pkg::POLICY_UC);

  always_comb begin
    port_staged              = '0;
    port_staged.req.op       = req_op_e'(i_req_op);
    port_staged.req.amo_op   = i_req_amo_op;
    port_staged.req.amo_type = i_req_amo_type;
    port_staged.req.sem      = sem_e'(i_req_sem);
    port_staged.req.scope    = bzm_pkg::scope_e'(i_req_scope);
    port_staged.req.chunk    = chunk_of(i_req_addr);
    port_staged.req.mask     = i_req_mask;
    port_staged.req.data     = i_req_data;
    port_staged.req.cmp      = i_req_cmp;
    port_staged.req.id       = i_req_id;
    port_staged.req.tag      = i_req_tag;
    port_staged.req.policy   = policy;

    if (refused) begin
      port_staged.req.cls = CLASS_ERROR;
    end else if (!is_amo) begin
      port_staged.req.cls = CLASS_PASS;
    end else if (place_local) begin
      port_staged.req.cls = CLASS_LOCAL;
    end else begin
      port_staged.req.cls = CLASS_FAR;
    end

    port_staged.release_part = !refused && (i_req_op == REQ_RELEASE || (is_amo && i_req_sem[1]));

    case (i_req_op)
      REQ_WRITE, REQ_DROP, REQ_REDUCE: port_staged.rsp_op = bzm_pkg::RSP_WRITE_ACK;
      REQ_ACQUIRE:                     port_staged.rsp_op = bzm_pkg::RSP_ACQUIRE_ACK;
      REQ_RELEASE:                     port_staged.rsp_op = bzm_pkg::RSP_RELEASE_ACK;
      default:                         port_staged.rsp_op = bzm_pkg::RSP_READ_DATA;
    endcase
  end

  // ACCEPT
  assign o_req_ready = room_r;
  assign accept = i_req_valid && room_r;
  // After a departure the younger place moves to place 0, so the head is always
  // place 0 and I2 reads it straight from flops.
  assign shift = take && valid_r[1];
  assign free = (valid_r[0] && !take) || shift;

  // HEAD
  assign head_valid = valid_r[0];
  assign head = staged_r[0];
  assign head_atomic = head.req.cls == CLASS_LOCAL || head.req.cls == CLASS_FAR;
  assign head_wide = head.req.scope == bzm_pkg::SCOPE_DEVICE ||
                     head.req.scope == bzm_pkg::SCOPE_SYSTEM;
  assign drained = !i_held_ids[head.req.id] && !i_far_busy_ids[head.req.id];
  assign plain_die = head.release_part && !head_atomic && !head_wide;

  always_comb begin
    o_dec_valid = 1'b0;
    o_err_valid = 1'b0;
    o_err       = '0;
    o_err.op    = head.rsp_op;
    o_err.id    = head.req.id;
    o_err.tag   = head.req.tag;
    o_err.error = 1'b1;

    if (head_valid) begin
      if (head.req.cls == CLASS_ERROR) begin
        o_err_valid = 1'b1;
      end else if (!head.release_part) begin
        o_dec_valid = 1'b1;
      end else if (plain_die && (step_r == STEP_IDLE || step_r == STEP_DRAIN)) begin
        o_dec_valid = drained && i_rel_room[head.req.id];
      end else if (step_r == STEP_DONE) begin
        if (head_atomic && (part_error_r || own_error_r)) begin
          o_err_valid = 1'b1;
        end else if (head_atomic || i_rel_room[head.req.id]) begin
          o_dec_valid = 1'b1;
        end
      end
    end
  end

  always_comb begin
    o_dec           = head.req;
    o_dec.rel_error = head.release_part && !head_atomic && own_error_r;
  end

  assign take = (o_dec_valid && i_dec_ready) || (o_err_valid && i_err_ready);

  // RELEASE PART STEPS
  // A plain DIE release is offered from its first cycle at the head once its requester
  // is drained. When I2 does not take it, it waits in STEP_DONE, where it stays offered.
  always_comb begin
    step_nxt       = step_r;
    part_error_nxt = part_error_r;
    own_error_nxt  = own_error_r;
    o_fence_valid  = 1'b0;
    o_fence        = '0;
    o_fence.scope  = head.req.scope;
    o_fence.id     = head.req.id;
    o_flush_valid  = 1'b0;

    case (step_r)
      STEP_IDLE: begin
        part_error_nxt = 1'b0;
        own_error_nxt  = 1'b0;
        if (head_valid && plain_die) begin
          if (drained && !take) begin
            step_nxt = STEP_DONE;
          end else if (!drained) begin
            step_nxt = STEP_DRAIN;
          end
        end else if (head_valid && head.release_part) begin
          step_nxt = STEP_DRAIN;
        end
      end
      STEP_DRAIN: begin
        if (plain_die) begin
          if (take) begin
            step_nxt = STEP_IDLE;
          end else if (drained) begin
            step_nxt = STEP_DONE;
          end
        end else if (drained) begin
          // a plain release here is wide
          step_nxt = head_atomic ? STEP_RELEASE : STEP_FLUSH;
        end
      end
      STEP_RELEASE: begin
        o_fence_valid = i_rel_room[head.req.id];
        if (o_fence_valid && i_fence_ready) begin
          step_nxt = STEP_RELEASE_WAIT;
        end
      end
      STEP_RELEASE_WAIT: begin
        if (i_fence_done_valid) begin
          part_error_nxt = i_fence_done_error;
          step_nxt = head_wide ? STEP_FLUSH : STEP_DONE;
        end
      end
      STEP_FLUSH: begin
        o_flush_valid = 1'b1;
        if (i_flush_ready) begin
          step_nxt = STEP_FLUSH_WAIT;
        end
      end
      STEP_FLUSH_WAIT: begin
        if (i_flush_done) begin
          step_nxt = STEP_OWN;
        end
      end
      STEP_OWN: begin
        o_fence.own   = 1'b1;
        o_fence.id    = OWN_ID;
        o_fence_valid = i_rel_room[OWN_ID];
        if (o_fence_valid && i_fence_ready) begin
          step_nxt = STEP_OWN_WAIT;
        end
      end
      STEP_OWN_WAIT: begin
        if (i_fence_done_valid) begin
          own_error_nxt = i_fence_done_error;
          step_nxt = STEP_DONE;
        end
      end
      STEP_DONE: begin
        if (take) begin
          step_nxt       = STEP_IDLE;
          part_error_nxt = 1'b0;
          own_error_nxt  = 1'b0;
        end
      end
      default: step_nxt = STEP_IDLE;
    endcase
  end

  // PLACES
  always_comb begin
    valid_nxt = take ? {1'b0, valid_r[1]} : valid_r;
    if (accept) begin
      valid_nxt[free] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      room_r       <= 1'b0;
      step_r       <= STEP_IDLE;
      part_error_r <= 1'b0;
      own_error_r  <= 1'b0;
    end else begin
      valid_r      <= valid_nxt;
      room_r       <= !(&valid_nxt);
      step_r       <= step_nxt;
      part_error_r <= part_error_nxt;
      own_error_r  <= own_error_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (shift) begin
      staged_r[0] <= staged_r[1];
    end
    if (accept) begin
      staged_r[free] <= port_staged;
    end
  end

  // EVENTS
  assign o_evt_refused   = o_err_valid && i_err_ready && head.req.cls == CLASS_ERROR;
  assign o_evt_reduce    = accept && i_req_op == REQ_REDUCE && !refused;
  assign o_evt_rel_error = step_r == STEP_OWN_WAIT && i_fence_done_valid && i_fence_done_error;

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
      i_req_id
  ) && $stable(
      i_req_tag
  ))
  else $error("bzm_amo_in: request withdrawn or changed before it was accepted");
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !(&valid_r))
  else $error("bzm_amo_in: request accepted with both places full");
  a_head_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> valid_r[0])
  else $error("bzm_amo_in: the younger place holds a request while the head place is empty");
  a_dec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dec_valid && !i_dec_ready |=> o_dec_valid && $stable(
      o_dec
  ))
  else $error("bzm_amo_in: decoded request withdrawn or changed before I2 took it");
  a_err_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_err_valid && !i_err_ready |=> o_err_valid && $stable(
      o_err
  ))
  else $error("bzm_amo_in: error answer withdrawn or changed before it was taken");
  a_fence_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fence_valid && !i_fence_ready |=> o_fence_valid && $stable(
      o_fence
  ))
  else $error("bzm_amo_in: release withdrawn or changed before it was taken");
  a_dec_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_valid |-> o_dec.cls != CLASS_ERROR)
  else $error("bzm_amo_in: a refused request left for I2");
  a_one_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_dec_valid && o_err_valid))
  else $error("bzm_amo_in: the head left on two outputs");
  a_fence_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fence_done_valid |-> step_r == STEP_RELEASE_WAIT || step_r == STEP_OWN_WAIT)
  else $error("bzm_amo_in: a release answer arrived with none outstanding");
  a_own_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fence_valid |-> i_rel_room[o_fence.id])
  else $error("bzm_amo_in: a release sent for an id with three outstanding");
  a_steps_at_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_r != STEP_IDLE |-> head_valid && head.release_part)
  else $error("bzm_amo_in: release part steps without a head that needs them");
  c_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &valid_r);
  c_wide_atomic_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) step_r == STEP_OWN_WAIT && head_atomic);
  c_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_err_valid && i_err_ready);
`endif

endmodule
