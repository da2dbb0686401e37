// Slice side of the atomic unit: request arbiter, answer router, passed-request counts and responses.
module bzm_amo_down
  import bzm_amo_pkg::*;
#(
    parameter int unsigned AMO_OWN_ID = OWN_ID_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // PASSED REQUESTS FROM I2
    input  logic                      i_pass_valid,
    output logic                      o_pass_ready,
    input  amo_req_t                  i_pass,
    output logic     [   BUCKETS-1:0] o_bucket_block,
    output logic     [REQUESTERS-1:0] o_rel_room,

    // RELEASE PARTS
    input  logic   i_fence_valid,
    output logic   o_fence_ready,
    input  fence_t i_fence,
    output logic   o_fence_done_valid,
    output logic   o_fence_done_error,

    // RESPONSES OF THE UNIT
    input  logic     i_err_valid,
    output logic     o_err_ready,
    input  rsp_t     i_err,
    input  logic     i_hold_rsp_valid,
    output logic     o_hold_rsp_ready,
    input  rsp_t     i_hold_rsp,
    input  logic     i_alu_rsp_valid,
    output logic     o_alu_rsp_ready,
    input  amo_rsp_t i_alu_rsp,
    input  logic     i_far_rsp_valid,
    output logic     o_far_rsp_ready,
    input  amo_rsp_t i_far_rsp,

    // CHUNK BUFFER
    input  logic        i_fetch_valid,
    output logic        o_fetch_ready,
    input  fetch_t      i_fetch,
    output logic        o_fill_valid,
    input  logic        i_fill_ready,
    output fill_t       o_fill,
    input  logic        i_write_valid,
    output logic        o_write_ready,
    input  write_t      i_write,
    output logic        o_write_done_valid,
    output write_done_t o_write_done,
    output logic        o_acq_clean,

    // FAR ENGINE
    input  logic       i_drop_valid,
    output logic       o_drop_ready,
    input  drop_t      i_drop,
    output logic       o_drop_done_valid,
    output drop_done_t o_drop_done,

    // SLICE REQUEST
    output logic                  o_dn_req_valid,
    input  logic                  i_dn_req_ready,
    output logic [           2:0] o_dn_req_op,
    output logic [           1:0] o_dn_req_scope,
    output logic [    ADDR_W-1:0] o_dn_req_addr,
    output logic [    MASK_W-1:0] o_dn_req_mask,
    output logic [CHUNK_BITS-1:0] o_dn_req_data,
    output logic [  REQ_ID_W-1:0] o_dn_req_id,
    output logic [ TXN_TAG_W-1:0] o_dn_req_tag,

    // SLICE RESPONSE
    input  logic                  i_dn_rsp_valid,
    output logic                  o_dn_rsp_ready,
    input  logic [           1:0] i_dn_rsp_op,
    input  logic [  REQ_ID_W-1:0] i_dn_rsp_id,
    input  logic [ TXN_TAG_W-1:0] i_dn_rsp_tag,
    input  logic [CHUNK_BITS-1:0] i_dn_rsp_data,
    input  logic                  i_dn_rsp_error,

    // UPSTREAM RESPONSE
    output logic                  o_rsp_valid,
    input  logic                  i_rsp_ready,
    output logic [           1:0] o_rsp_op,
    output logic [  REQ_ID_W-1:0] o_rsp_id,
    output logic [ TXN_TAG_W-1:0] o_rsp_tag,
    output logic [CHUNK_BITS-1:0] o_rsp_data,
    output logic                  o_rsp_error
);

  localparam logic [REQ_ID_W-1:0] OWN_ID = REQ_ID_W'(AMO_OWN_ID);
  localparam int unsigned PLACES = 2;
  localparam int unsigned FRESH_W = PASS_W + 1;
  localparam int unsigned SOURCES = 5;
  localparam int unsigned SLOT_INFO_W = 2 + 1 + 1 + BUCKET_W;

  typedef enum logic [1:0] {
    SLOT_PASS,  // answer goes upstream
    SLOT_RELEASE,  // release of a release part
    SLOT_ACQUIRE  // acquire part of a parked response
  } slot_kind_e;

  // what a downstream tag of a requester-id request stands for
  typedef struct packed {
    slot_kind_e           kind;
    logic                 counted;      // a plain request in its bucket's count
    logic                 force_error;  // its release part's own release failed
    logic [TXN_TAG_W-1:0] tag;          // the requester's tag
    logic [BUCKET_W-1:0]  aux;          // bucket, or parked entry
  } slot_t;

  // one entry of the pass queue
  typedef struct packed {
    dn_req_t             req;
    logic                own;          // release under the unit's own id
    logic                part;         // release of a release part
    logic                counted;
    logic [BUCKET_W-1:0] bucket;
    logic                force_error;
  } pass_t;

  typedef enum logic [2:0] {
    SRC_WRITE,
    SRC_FETCH,
    SRC_DROP,
    SRC_ACQUIRE,
    SRC_PASS,
    SRC_NONE
  } src_e;

  // PASS QUEUE
  logic [PLACES-1:0] pass_valid_r;
  logic [PLACES-1:0] pass_valid_nxt;
  logic pass_old_r;
  logic pass_old_nxt;
  logic pass_room_r;
  pass_t pass_r[PLACES];
  pass_t pass_in;
  logic pass_push;
  logic pass_pop;
  logic pass_free;
  pass_t pass_head;

  // TAG POOL
  // Tags and kinds are kept apart, because synthesis maps no flop array over 4,096 bits.
  logic [TXN_TAG_W-1:0] slot_tag_r[PASS_SLOTS];
  logic [SLOT_INFO_W-1:0] slot_info_r[PASS_SLOTS];
  logic [FRESH_W-1:0] fresh_r;  // slots never used since reset
  logic [PASS_W-1:0] freed_r[PASS_SLOTS];
  logic [FRESH_W-1:0] freed_head_r;  // one bit wider than an index, so full and empty differ
  logic [FRESH_W-1:0] freed_tail_r;
  logic pool_ready;
  logic [PASS_W-1:0] pool_slot;
  logic pool_take;
  logic pool_give;
  logic give_r;  // an answered slot goes back one cycle later
  logic [PASS_W-1:0] give_tag_r;
  logic give_counted_r;
  logic [BUCKET_W-1:0] give_bucket_r;
  slot_t pool_record;

  // COUNTS
  logic [BUCKET_CNT_W-1:0] bucket_count_r[BUCKETS];
  logic [REL_CNT_W-1:0] rel_count_r[REQUESTERS];
  logic [BUCKET_W-1:0] write_bucket;
  logic [BUCKET_W-1:0] fetch_bucket;
  logic [BUCKET_W-1:0] drop_bucket;
  logic [BUCKET_CNT_W-1:0] bucket_count_nxt[BUCKETS];
  logic [BUCKETS-1:0] bucket_zero_r;
  logic write_clear;
  logic fetch_clear;
  logic drop_clear;
  logic rel_push;
  logic [REQ_ID_W-1:0] rel_push_id;
  logic rel_done;

  // PARKED ACQUIRE PARTS
  logic [FENCE_ENTRIES-1:0] park_valid_r;
  logic [FENCE_ENTRIES-1:0] park_issued_r;
  logic [FENCE_ENTRIES-1:0] park_answered_r;
  // The parked data is kept apart from the heads for the same reason as the tag pool.
  bzm_pkg::rsp_op_e park_op_r[FENCE_ENTRIES];
  logic [REQ_ID_W-1:0] park_id_r[FENCE_ENTRIES];
  logic [TXN_TAG_W-1:0] park_tag_r[FENCE_ENTRIES];
  logic [FENCE_ENTRIES-1:0] park_error_r;
  logic [CHUNK_BITS-1:0] park_data_r[FENCE_ENTRIES];
  bzm_pkg::scope_e park_scope_r[FENCE_ENTRIES];
  logic park_free_valid;
  logic [FENCE_W-1:0] park_free;
  logic park_issue_valid;
  logic [FENCE_W-1:0] park_issue_r;
  logic [BUF_WRITES-1:0] write_busy_r[BUF_ENTRIES];  // tags of unit writes in flight
  logic [1:0] write_slot;
  logic [1:0] write_slot_r;
  own_kind_e write_kind;
  logic [1:0] answer_write_slot;
  logic answer_write;
  logic [FENCE_W-1:0] park_issue;
  logic park_out_valid;
  logic [FENCE_W-1:0] park_out;
  logic park_alloc;
  rsp_t park_alloc_rsp;
  bzm_pkg::scope_e park_alloc_scope;
  logic park_answer;
  logic park_leave;

  // SLICE REQUEST ARBITER
  src_e sel;
  src_e sel_r;
  logic locked_r;
  logic take;
  dn_req_t offer;

  // ANSWER ROUTER
  logic answer;
  logic answer_own;
  own_kind_e answer_kind;
  logic [4:0] answer_index;
  slot_t answer_slot;
  logic answer_upstream;
  logic answer_fill;
  rsp_t answer_rsp;
  logic rsp_room_r;
  logic fill_valid_r;
  fill_t fill_r;
  logic fill_valid_nxt;

  // RESPONSE ARBITER AND OUTPUT QUEUE
  logic [SOURCES-1:0] want;
  logic [SOURCES-1:0] grant;
  logic [SOURCES-1:0] last_grant_r;  // one-hot source served last
  rsp_t internal_rsp;
  logic internal_push;
  logic internal_waiting;
  logic out_blocked;
  logic yield_r;
  logic [PLACES-1:0] out_valid_r;
  logic [PLACES-1:0] out_valid_nxt;
  logic out_old_r;
  logic out_old_nxt;
  logic out_room_r;
  rsp_t out_r[PLACES];
  logic out_push;
  rsp_t out_in;
  logic out_pop;
  logic out_free;

  // PASS QUEUE
  // Release parts enter the same queue as passed requests, so a release never
  // overtakes a request of its requester that was passed before it.
  assign o_pass_ready = pass_room_r;
  assign o_fence_ready = pass_room_r && !i_pass_valid;
  assign pass_push = (i_pass_valid && o_pass_ready) || (i_fence_valid && o_fence_ready);
  assign pass_free = pass_valid_r[0];

  always_comb begin
    pass_in = '0;
    if (i_pass_valid) begin
      pass_in.req.op = 3'(i_pass.op);
      pass_in.req.scope = i_pass.scope;
      pass_in.req.chunk = i_pass.chunk;
      pass_in.req.mask = i_pass.mask;
      pass_in.req.data = i_pass.data;
      pass_in.req.id = i_pass.id;
      pass_in.req.tag = i_pass.tag;
      pass_in.counted = i_pass.op == REQ_READ || i_pass.op == REQ_WRITE || i_pass.op == REQ_DROP;
      pass_in.bucket = bucket_of(line_of(i_pass.chunk));
      pass_in.force_error = i_pass.rel_error;
    end else begin
      pass_in.req.op    = 3'(REQ_RELEASE);
      pass_in.req.scope = i_fence.scope;
      pass_in.req.id    = i_fence.own ? OWN_ID : i_fence.id;
      pass_in.req.tag   = {3'(OWN_RELEASE), 5'd0};
      pass_in.own       = i_fence.own;
      pass_in.part      = !i_fence.own;
    end
  end

  assign pass_head = pass_r[pass_old_r];

  always_comb begin
    pass_valid_nxt = pass_valid_r;
    if (pass_pop) begin
      pass_valid_nxt[pass_old_r] = 1'b0;
    end
    if (pass_push) begin
      pass_valid_nxt[pass_free] = 1'b1;
    end
  end

  assign pass_old_nxt = (pass_valid_r[pass_old_r] && !pass_pop) ? pass_old_r :
                      (pass_valid_r[!pass_old_r] ? !pass_old_r : pass_free);

  // TAG POOL
  // Slots come from a count of never-used slots first and then from the queue of
  // freed ones, so reset needs no walk over the pool.
  assign pool_ready = fresh_r < FRESH_W'(PASS_SLOTS) || freed_head_r != freed_tail_r;
  assign pool_slot = fresh_r < FRESH_W'(PASS_SLOTS) ? PASS_W'(fresh_r) :
                     freed_r[freed_head_r[PASS_W-1:0]];

  // SLICE REQUEST ARBITER
  assign write_bucket = bucket_of(line_of(i_write.chunk));
  assign fetch_bucket = bucket_of(line_of(i_fetch.chunk));
  assign drop_bucket = bucket_of(line_of(i_drop.chunk));
  assign write_clear = bucket_zero_r[write_bucket];
  assign fetch_clear = bucket_zero_r[fetch_bucket];
  assign drop_clear = bucket_zero_r[drop_bucket];

  always_comb begin
    park_issue_valid = 1'b0;
    park_issue       = '0;
    for (int f = FENCE_ENTRIES - 1; f >= 0; f--) begin
      if (park_valid_r[f] && !park_issued_r[f]) begin
        park_issue_valid = 1'b1;
        park_issue       = FENCE_W'(f);
      end
    end
    if (locked_r && sel_r == SRC_ACQUIRE) begin
      park_issue = park_issue_r;
    end
  end

  // Each write of an entry in flight has its own tag, because the slice matches
  // answers by id and tag. The buffer keeps at most three unanswered per entry.
  always_comb begin
    write_slot = 2'd0;
    for (int w = BUF_WRITES - 1; w >= 0; w--) begin
      if (!write_busy_r[i_write.entry][w]) begin
        write_slot = 2'(w);
      end
    end
    if (locked_r && sel_r == SRC_WRITE) begin
      write_slot = write_slot_r;
    end
    case (write_slot)
      2'd1:    write_kind = OWN_WRITE_SECOND;
      2'd2:    write_kind = OWN_WRITE_THIRD;
      default: write_kind = OWN_WRITE;
    endcase
  end

  // An offer stays the same until the slice takes it, so a bucket count that rises
  // behind an offered unit request does not take the offer back.
  always_comb begin
    if (locked_r) begin
      sel = sel_r;
    end else if (i_write_valid && write_clear) begin
      sel = SRC_WRITE;
    end else if (i_fetch_valid && fetch_clear) begin
      sel = SRC_FETCH;
    end else if (i_drop_valid && drop_clear) begin
      sel = SRC_DROP;
    end else if (park_issue_valid && pool_ready) begin
      sel = SRC_ACQUIRE;
    end else if (pass_valid_r[pass_old_r] && (pass_head.own || pool_ready)) begin
      sel = SRC_PASS;
    end else begin
      sel = SRC_NONE;
    end
  end

  always_comb begin
    offer = '0;
    case (sel)
      SRC_WRITE: begin
        offer.op    = 3'(REQ_WRITE);
        offer.chunk = i_write.chunk;
        offer.mask  = i_write.mask;
        offer.data  = i_write.data;
        offer.id    = OWN_ID;
        offer.tag   = {3'(write_kind), i_write.entry};
      end
      SRC_FETCH: begin
        offer.op    = 3'(REQ_READ);
        offer.chunk = i_fetch.chunk;
        offer.mask  = '1;
        offer.id    = OWN_ID;
        offer.tag   = {3'(OWN_FETCH), i_fetch.entry};
      end
      SRC_DROP: begin
        offer.op    = 3'(REQ_DROP);
        offer.chunk = i_drop.chunk;
        offer.mask  = '1;
        offer.id    = OWN_ID;
        offer.tag   = {3'(OWN_DROP), i_drop.slot};
      end
      SRC_ACQUIRE: begin
        offer.op    = 3'(REQ_ACQUIRE);
        offer.scope = park_scope_r[park_issue];
        offer.id    = park_id_r[park_issue];
        offer.tag   = pool_slot;
      end
      SRC_PASS: begin
        offer     = pass_head.req;
        offer.tag = pass_head.own ? pass_head.req.tag : pool_slot;
      end
      default: offer = '0;
    endcase
  end

  assign o_dn_req_valid = sel != SRC_NONE;
  assign o_dn_req_op = offer.op;
  assign o_dn_req_scope = 2'(offer.scope);
  assign o_dn_req_addr = {offer.chunk, 6'd0};
  assign o_dn_req_mask = offer.mask;
  assign o_dn_req_data = offer.data;
  assign o_dn_req_id = offer.id;
  assign o_dn_req_tag = offer.tag;
  assign take = o_dn_req_valid && i_dn_req_ready;

  assign o_write_ready = take && sel == SRC_WRITE;
  assign o_fetch_ready = take && sel == SRC_FETCH;
  assign o_drop_ready = take && sel == SRC_DROP;
  assign pass_pop = take && sel == SRC_PASS;

  assign pool_take = take && (sel == SRC_ACQUIRE || (sel == SRC_PASS && !pass_head.own));

  always_comb begin
    pool_record = '0;
    if (sel == SRC_ACQUIRE) begin
      pool_record.kind = SLOT_ACQUIRE;
      pool_record.aux  = BUCKET_W'(park_issue);
    end else begin
      pool_record.kind        = pass_head.part ? SLOT_RELEASE : SLOT_PASS;
      pool_record.counted     = pass_head.counted;
      pool_record.force_error = pass_head.force_error;
      pool_record.tag         = pass_head.req.tag;
      pool_record.aux         = pass_head.bucket;
    end
  end

  // ANSWER ROUTER
  assign o_dn_rsp_ready = rsp_room_r;
  assign answer         = i_dn_rsp_valid && rsp_room_r;
  assign answer_own     = i_dn_rsp_id == OWN_ID;
  assign answer_kind    = own_kind_e'(i_dn_rsp_tag[7:5]);
  assign answer_index   = i_dn_rsp_tag[4:0];
  always_comb begin
    {answer_slot.kind, answer_slot.counted, answer_slot.force_error, answer_slot.aux} =
        slot_info_r[i_dn_rsp_tag];
    answer_slot.tag = slot_tag_r[i_dn_rsp_tag];
  end

  assign answer_upstream = answer && !answer_own && answer_slot.kind == SLOT_PASS;
  assign answer_fill     = answer && answer_own && answer_kind == OWN_FETCH;
  assign pool_give       = answer && !answer_own;
  assign park_answer     = answer && !answer_own && answer_slot.kind == SLOT_ACQUIRE;

  always_comb begin
    answer_rsp       = '0;
    answer_rsp.op    = bzm_pkg::rsp_op_e'(i_dn_rsp_op);
    answer_rsp.id    = i_dn_rsp_id;
    answer_rsp.tag   = answer_slot.tag;
    answer_rsp.error = i_dn_rsp_error || answer_slot.force_error;
    answer_rsp.data  = answer_rsp.error ? '0 : i_dn_rsp_data;
  end

  assign answer_write = answer && answer_own &&
                        answer_kind inside {OWN_WRITE, OWN_WRITE_SECOND, OWN_WRITE_THIRD};
  assign answer_write_slot = answer_kind == OWN_WRITE_SECOND ? 2'd1 :
                             (answer_kind == OWN_WRITE_THIRD ? 2'd2 : 2'd0);
  assign o_write_done_valid = answer_write;
  assign o_write_done.entry = BUF_W'(answer_index);
  assign o_write_done.error = i_dn_rsp_error;
  assign o_drop_done_valid = answer && answer_own && answer_kind == OWN_DROP;
  assign o_drop_done.slot = FAR_SLOT_W'(answer_index);
  assign o_drop_done.error = i_dn_rsp_error;
  assign o_fence_done_valid = answer && ((answer_own && answer_kind == OWN_RELEASE) ||
                                      (!answer_own && answer_slot.kind == SLOT_RELEASE));
  assign o_fence_done_error = i_dn_rsp_error;

  assign o_fill_valid = fill_valid_r;
  assign o_fill = fill_r;
  assign fill_valid_nxt = answer_fill || (fill_valid_r && !i_fill_ready);

  assign rel_done = answer && i_dn_rsp_op == 2'(bzm_pkg::RSP_RELEASE_ACK);

  // PARKED ACQUIRE PARTS
  always_comb begin
    park_free_valid = 1'b0;
    park_free       = '0;
    park_out_valid  = 1'b0;
    park_out        = '0;
    for (int f = FENCE_ENTRIES - 1; f >= 0; f--) begin
      if (!park_valid_r[f]) begin
        park_free_valid = 1'b1;
        park_free       = FENCE_W'(f);
      end
      if (park_valid_r[f] && park_answered_r[f]) begin
        park_out_valid = 1'b1;
        park_out       = FENCE_W'(f);
      end
    end
  end

  // RESPONSE ARBITER
  // Sources: refused requests, failed fetches, local results, far results and
  // answered acquire parts. A result with an acquire part goes to a parked entry
  // instead of the output queue.
  assign out_blocked = (answer && !answer_own) || !out_room_r;
  assign want[0] = i_err_valid && !out_blocked;
  assign want[1] = i_hold_rsp_valid && !out_blocked;
  assign want[2] = i_alu_rsp_valid && (i_alu_rsp.acquire ? park_free_valid : !out_blocked);
  assign want[3] = i_far_rsp_valid && (i_far_rsp.acquire ? park_free_valid : !out_blocked);
  assign want[4] = park_out_valid && !out_blocked;
  assign internal_waiting = i_err_valid || i_hold_rsp_valid || i_alu_rsp_valid ||
                            i_far_rsp_valid || park_out_valid;

  // round robin from the source after the one served last
  always_comb begin
    logic [2*SOURCES-1:0] doubled;
    logic [2*SOURCES-1:0] mask_after;
    logic [2*SOURCES-1:0] first_after;
    doubled    = {want, want};
    mask_after = '0;
    for (int s = 0; s < 2 * SOURCES; s++) begin
      for (int p = 0; p < SOURCES; p++) begin
        if (last_grant_r[p] && s > p) begin
          mask_after[s] = 1'b1;
        end
      end
    end
    first_after = '0;
    for (int s = 2 * SOURCES - 1; s >= 0; s--) begin
      if (doubled[s] && mask_after[s]) begin
        first_after    = '0;
        first_after[s] = 1'b1;
      end
    end
    grant = first_after[SOURCES-1:0] | first_after[2*SOURCES-1:SOURCES];
  end

  assign o_err_ready      = grant[0];
  assign o_hold_rsp_ready = grant[1];
  assign o_alu_rsp_ready  = grant[2];
  assign o_far_rsp_ready  = grant[3];
  assign park_leave       = grant[4];

  assign park_alloc       = (grant[2] && i_alu_rsp.acquire) || (grant[3] && i_far_rsp.acquire);
  assign park_alloc_rsp   = grant[2] ? i_alu_rsp.rsp : i_far_rsp.rsp;
  assign park_alloc_scope = grant[2] ? i_alu_rsp.scope : i_far_rsp.scope;

  always_comb begin
    internal_rsp = '0;
    if (grant[0]) begin
      internal_rsp = i_err;
    end else if (grant[1]) begin
      internal_rsp = i_hold_rsp;
    end else if (grant[2]) begin
      internal_rsp = i_alu_rsp.rsp;
    end else if (grant[3]) begin
      internal_rsp = i_far_rsp.rsp;
    end else if (grant[4]) begin
      internal_rsp.op    = park_op_r[park_out];
      internal_rsp.id    = park_id_r[park_out];
      internal_rsp.tag   = park_tag_r[park_out];
      internal_rsp.data  = park_data_r[park_out];
      internal_rsp.error = park_error_r[park_out];
      if (internal_rsp.error) begin
        internal_rsp.data = '0;
      end
    end
  end

  assign internal_push = |grant && !park_alloc;

  // OUTPUT QUEUE
  assign out_push = answer_upstream || internal_push;
  assign out_in   = answer_upstream ? answer_rsp : internal_rsp;
  assign out_free = out_valid_r[0];
  assign out_pop  = o_rsp_valid && i_rsp_ready;

  assign o_rsp_valid = out_valid_r[out_old_r];
  assign o_rsp_op    = 2'(out_r[out_old_r].op);
  assign o_rsp_id    = out_r[out_old_r].id;
  assign o_rsp_tag   = out_r[out_old_r].tag;
  assign o_rsp_data  = out_r[out_old_r].data;
  assign o_rsp_error = out_r[out_old_r].error;

  always_comb begin
    out_valid_nxt = out_valid_r;
    if (out_pop) begin
      out_valid_nxt[out_old_r] = 1'b0;
    end
    if (out_push) begin
      out_valid_nxt[out_free] = 1'b1;
    end
  end

  assign out_old_nxt = (out_valid_r[out_old_r] && !out_pop) ? out_old_r :
                       (out_valid_r[!out_old_r] ? !out_old_r : out_free);

  // COUNT UPDATES
  assign rel_push = pass_push && pass_in.req.op == 3'(REQ_RELEASE);
  assign rel_push_id = pass_in.req.id;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < BUCKETS; b++) begin
        bucket_count_r[b] <= '0;
      end
      for (int r = 0; r < REQUESTERS; r++) begin
        rel_count_r[r] <= '0;
      end
    end else begin
      for (int b = 0; b < BUCKETS; b++) begin
        bucket_count_r[b] <= bucket_count_nxt[b];
      end
      for (int r = 0; r < REQUESTERS; r++) begin
        if ((rel_push && rel_push_id == REQ_ID_W'(r)) &&
            !(rel_done && i_dn_rsp_id == REQ_ID_W'(r))) begin
          rel_count_r[r] <= rel_count_r[r] + 1'b1;
        end else if (!(rel_push && rel_push_id == REQ_ID_W'(r)) &&
                     (rel_done && i_dn_rsp_id == REQ_ID_W'(r))) begin
          rel_count_r[r] <= rel_count_r[r] - 1'b1;
        end
      end
    end
  end

  // A passed request counts from the cycle it enters the pass queue, and its answer
  // takes it off one cycle after the answer, which only delays a waiting unit request.
  always_comb begin
    for (int b = 0; b < BUCKETS; b++) begin
      bucket_count_nxt[b] = bucket_count_r[b];
      if (pass_push && pass_in.counted && pass_in.bucket == BUCKET_W'(b)) begin
        bucket_count_nxt[b] = bucket_count_nxt[b] + 1'b1;
      end
      if (give_r && give_counted_r && give_bucket_r == BUCKET_W'(b)) begin
        bucket_count_nxt[b] = bucket_count_nxt[b] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      o_rel_room[r] = rel_count_r[r] < REL_CNT_W'(REL_LIMIT);
    end
  end

  // CONTROL STATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= '0;
      pass_old_r   <= 1'b0;
      pass_room_r  <= 1'b0;
      fresh_r      <= '0;
      freed_head_r <= '0;
      freed_tail_r <= '0;
      locked_r     <= 1'b0;
      sel_r        <= SRC_NONE;
      park_issue_r <= '0;
      write_slot_r <= '0;
      for (int e = 0; e < BUF_ENTRIES; e++) begin
        write_busy_r[e] <= '0;
      end
      park_valid_r    <= '0;
      park_issued_r   <= '0;
      park_answered_r <= '0;
      rsp_room_r      <= 1'b0;
      fill_valid_r    <= 1'b0;
      yield_r         <= 1'b0;
      last_grant_r    <= SOURCES'(1);
      out_valid_r     <= '0;
      out_old_r       <= 1'b0;
      out_room_r      <= 1'b0;
      o_bucket_block  <= '0;
      bucket_zero_r   <= '1;
      give_r          <= 1'b0;
      o_acq_clean     <= 1'b0;
    end else begin
      give_r <= pool_give;
      o_acq_clean <= take && offer.op == 3'(REQ_ACQUIRE) &&
                     (offer.scope == bzm_pkg::SCOPE_DEVICE || offer.scope == bzm_pkg::SCOPE_SYSTEM);
      for (int b = 0; b < BUCKETS; b++) begin
        bucket_zero_r[b] <= bucket_count_nxt[b] == '0;
      end
      pass_valid_r <= pass_valid_nxt;
      pass_old_r   <= pass_old_nxt;
      pass_room_r  <= !(&pass_valid_nxt);

      if (pool_take && fresh_r < FRESH_W'(PASS_SLOTS)) begin
        fresh_r <= fresh_r + 1'b1;
      end
      if (pool_take && fresh_r == FRESH_W'(PASS_SLOTS)) begin
        freed_head_r <= freed_head_r + 1'b1;
      end
      if (give_r) begin
        freed_tail_r <= freed_tail_r + 1'b1;
      end

      locked_r <= o_dn_req_valid && !i_dn_req_ready;
      sel_r <= sel;
      park_issue_r <= park_issue;
      write_slot_r <= write_slot;
      if (take && sel == SRC_WRITE) begin
        write_busy_r[i_write.entry][write_slot] <= 1'b1;
      end
      if (answer_write) begin
        write_busy_r[BUF_W'(answer_index)][answer_write_slot] <= 1'b0;
      end

      if (park_alloc) begin
        park_valid_r[park_free]    <= 1'b1;
        park_issued_r[park_free]   <= 1'b0;
        park_answered_r[park_free] <= 1'b0;
      end
      if (take && sel == SRC_ACQUIRE) begin
        park_issued_r[park_issue] <= 1'b1;
      end
      if (park_answer) begin
        park_answered_r[answer_slot.aux[FENCE_W-1:0]] <= 1'b1;
      end
      if (park_leave) begin
        park_valid_r[park_out] <= 1'b0;
      end

      // The answer port takes one answer a cycle while the output queue and the
      // fill register have room, and leaves one cycle to waiting results after
      // each upstream answer, so results are never starved by passed traffic.
      yield_r <= internal_waiting && answer_upstream && !yield_r;
      rsp_room_r   <= !(&out_valid_nxt) && !fill_valid_nxt &&
                      !(internal_waiting && answer_upstream && !yield_r);
      fill_valid_r <= fill_valid_nxt;

      if (|grant) begin
        last_grant_r <= grant;
      end

      out_valid_r <= out_valid_nxt;
      out_old_r   <= out_old_nxt;
      out_room_r  <= !(&out_valid_nxt);

      for (int b = 0; b < BUCKETS; b++) begin
        o_bucket_block[b] <= (i_write_valid && !write_clear && write_bucket == BUCKET_W'(b)) ||
                             (i_fetch_valid && !fetch_clear && fetch_bucket == BUCKET_W'(b)) ||
                             (i_drop_valid && !drop_clear && drop_bucket == BUCKET_W'(b));
      end
    end
  end

  // RECORDS
  always_ff @(posedge i_clk) begin
    if (pass_push) begin
      pass_r[pass_free] <= pass_in;
    end
    if (pool_take) begin
      slot_tag_r[pool_slot] <= pool_record.tag;
      slot_info_r[pool_slot] <= {
        pool_record.kind, pool_record.counted, pool_record.force_error, pool_record.aux
      };
    end
    if (give_r) begin
      freed_r[freed_tail_r[PASS_W-1:0]] <= give_tag_r;
    end
    give_tag_r     <= i_dn_rsp_tag;
    give_counted_r <= answer_slot.counted;
    give_bucket_r  <= answer_slot.aux;
    if (park_alloc) begin
      park_op_r[park_free] <= park_alloc_rsp.op;
      park_id_r[park_free] <= park_alloc_rsp.id;
      park_tag_r[park_free] <= park_alloc_rsp.tag;
      park_data_r[park_free] <= park_alloc_rsp.data;
      park_error_r[park_free] <= park_alloc_rsp.error;
      park_scope_r[park_free] <= park_alloc_scope;
    end
    if (park_answer) begin
      park_error_r[answer_slot.aux[FENCE_W-1:0]] <= park_error_r[answer_slot.aux[FENCE_W-1:0]] ||
                                                 i_dn_rsp_error;
    end
    if (answer_fill) begin
      fill_r.entry <= BUF_W'(answer_index);
      fill_r.data  <= i_dn_rsp_data;
      fill_r.error <= i_dn_rsp_error;
    end
    if (out_push) begin
      out_r[out_free] <= out_in;
    end
  end

  // Passed requests carry the whole decoded record, of which the slice needs only its fields.
  logic unused_pass;
  assign unused_pass = ^{i_pass.cls, i_pass.amo_op, i_pass.amo_type, i_pass.sem, i_pass.cmp,
                         i_pass.policy};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PASS_SLOTS-1:0] slot_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
    end else begin
      if (pool_take) begin
        slot_busy_r[pool_slot] <= 1'b1;
      end
      if (give_r) begin
        slot_busy_r[give_tag_r] <= 1'b0;
      end
    end
  end

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_dn_req_valid && !i_dn_req_ready |=> o_dn_req_valid && $stable(
      o_dn_req_op
  ) && $stable(
      o_dn_req_scope
  ) && $stable(
      o_dn_req_addr
  ) && $stable(
      o_dn_req_mask
  ) && $stable(
      o_dn_req_data
  ) && $stable(
      o_dn_req_id
  ) && $stable(
      o_dn_req_tag
  ))
  else $error("bzm_amo_down: slice request withdrawn or changed before it was taken");
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp_op
  ) && $stable(
      o_rsp_id
  ) && $stable(
      o_rsp_tag
  ) && $stable(
      o_rsp_data
  ) && $stable(
      o_rsp_error
  ))
  else $error("bzm_amo_down: upstream response withdrawn or changed before it was taken");
  a_error_data_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && o_rsp_error |-> o_rsp_data == '0)
  else $error("bzm_amo_down: error response with data");
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
      o_fill
  ))
  else $error("bzm_amo_down: fill withdrawn or changed before the buffer took it");
  a_pool_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_take |-> !slot_busy_r[pool_slot])
  else $error("bzm_amo_down: downstream tag %0d given out twice", pool_slot);
  a_answer_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pool_give |-> slot_busy_r[i_dn_rsp_tag])
  else $error("bzm_amo_down: slice answer for tag %0d, which is not outstanding", i_dn_rsp_tag);
  a_own_answer_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    answer && answer_own |-> answer_kind inside {OWN_FETCH, OWN_WRITE, OWN_DROP, OWN_RELEASE,
                                                  OWN_WRITE_SECOND, OWN_WRITE_THIRD})
  else $error("bzm_amo_down: answer under the unit's id with an unknown tag");
  a_pass_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_push |-> !pass_valid_r[pass_free])
  else $error("bzm_amo_down: pass queue overflow");
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> !out_valid_r[out_free])
  else $error("bzm_amo_down: output queue overflow");
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(answer_upstream && internal_push))
  else $error("bzm_amo_down: two responses for the output queue in one cycle");
  a_fill_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) answer_fill |-> !fill_valid_r || i_fill_ready)
  else $error("bzm_amo_down: fill arrived with the fill register full");
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_alloc |-> park_free_valid)
  else $error("bzm_amo_down: acquire part parked with the table full");
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
  else $error("bzm_amo_down: two response sources served in one cycle");
  a_fourth_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rel_push |-> rel_count_r[rel_push_id] < REL_CNT_W'(REL_LIMIT))
  else $error("bzm_amo_down: a fourth release of id %0d", rel_push_id);
  a_release_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rel_done |-> rel_count_r[i_dn_rsp_id] != '0)
  else $error("bzm_amo_down: release answer for id %0d with none outstanding", i_dn_rsp_id);
  a_unit_request_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && !locked_r && sel inside {SRC_WRITE, SRC_FETCH, SRC_DROP} |->
      bucket_count_r[bucket_of(
      line_of(offer.chunk)
  )] == '0)
  else $error("bzm_amo_down: unit request sent while passed requests of its bucket are unanswered");
  c_yield :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) yield_r && internal_waiting);
  c_parked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &park_valid_r);
  c_pool_reuse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pool_take && fresh_r == FRESH_W'(PASS_SLOTS));
`endif

endmodule
