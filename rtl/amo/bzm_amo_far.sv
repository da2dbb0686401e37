// Far engine: AXI atomic transactions per lane for the far atomics of up to 32 chunks.
module bzm_amo_far
  import bzm_amo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REQUESTS FROM I2
    input  logic     i_req_valid,
    output logic     o_req_ready,
    input  far_req_t i_req,

    // STATE FOR THE CONFLICT CHECK
    output far_tag_t [ FAR_SLOTS-1:0] o_tags,
    output logic     [ FAR_SLOTS-1:0] o_wake,
    output logic     [REQUESTERS-1:0] o_busy_ids,

    // BUFFER EVICTION
    output logic             o_evict_valid,
    input  logic             i_evict_ready,
    output logic [BUF_W-1:0] o_evict_entry,
    input  logic             i_evict_done_valid,
    input  logic [BUF_W-1:0] i_evict_done_entry,

    // DROP THROUGH THE SLICE
    output logic       o_drop_valid,
    input  logic       i_drop_ready,
    output drop_t      o_drop,
    input  logic       i_drop_done_valid,
    input  drop_done_t i_drop_done,

    // RESPONSES
    output logic     o_rsp_valid,
    input  logic     i_rsp_ready,
    output amo_rsp_t o_rsp,

    // AXI WRITE ADDRESS
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [    ADDR_W-1:0] o_awaddr,
    output logic [ AXI_LEN_W-1:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic [AXI_ATOP_W-1:0] o_awatop,
    output logic [AXI_USER_W-1:0] o_awuser,

    // AXI WRITE DATA
    output logic                  o_wvalid,
    input  logic                  i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,

    // AXI WRITE RESPONSE
    input  logic                i_bvalid,
    output logic                o_bready,
    input  logic [AXI_ID_W-1:0] i_bid,
    input  logic [         1:0] i_bresp,

    // AXI READ DATA
    input  logic                  i_rvalid,
    output logic                  o_rready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,

    // EVENTS
    output logic                 o_evt_far,
    output logic [FAR_CNT_W-1:0] o_evt_pending,
    output logic [FAR_ERR_W-1:0] o_evt_far_error,
    output logic                 o_evt_drop_error
);

  localparam int unsigned TXNS = FAR_OUTSTANDING;
  localparam int unsigned TXN_W = $clog2(TXNS);
  localparam int unsigned SEQ_W = FAR_CNT_W;  // wider than the 32 transactions one slot can have
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BUS_WORDS = AXI_DATA_W / LANE_BITS;
  localparam int unsigned BUS_WORD_W = $clog2(BUS_WORDS);

  typedef enum logic [2:0] {
    SLOT_FREE       = 3'd0,
    SLOT_EVICT      = 3'd1,  // buffer entry to be written and freed
    SLOT_EVICT_WAIT = 3'd2,
    SLOT_DROP       = 3'd3,
    SLOT_DROP_WAIT  = 3'd4,
    SLOT_ACTIVE     = 3'd5,  // lanes may issue
    SLOT_FAILED     = 3'd6,  // drop answered with error
    SLOT_RESERVED   = 3'd7   // taken for the request in the input register
  } slot_state_e;

  typedef logic [LANES-1:0][LANE_BITS-1:0] lanes_t;

  // SLOT STATE
  slot_state_e [FAR_SLOTS-1:0] slot_state_r;
  chunk_t [FAR_SLOTS-1:0] slot_chunk_r;
  logic [FAR_SLOTS-1:0][BUF_W-1:0] slot_entry_r;
  logic [FAR_SLOTS-1:0][SEQ_W-1:0] b_issue_r;
  logic [FAR_SLOTS-1:0][SEQ_W-1:0] r_issue_r;
  logic [FAR_SLOTS-1:0][SEQ_W-1:0] b_expect_r;
  logic [FAR_SLOTS-1:0][SEQ_W-1:0] r_expect_r;
  logic [FAR_SLOTS-1:0] wake_r;

  // REQUEST ENTRIES
  logic [FAR_REQS-1:0] req_valid_r;
  logic [FAR_REQS-1:0][FAR_REQS-1:0] older_r;  // [f][e]: f was taken before e
  logic [FAR_REQS-1:0][FAR_SLOT_W-1:0] req_slot_r;
  logic [FAR_REQS-1:0] req_atomic_r;  // ATOMIC, else REDUCE
  logic [FAR_REQS-1:0][3:0] req_amo_op_r;
  logic [FAR_REQS-1:0][2:0] req_amo_type_r;
  logic [FAR_REQS-1:0] req_acquire_r;
  bzm_pkg::scope_e [FAR_REQS-1:0] req_scope_r;
  logic [FAR_REQS-1:0][REQ_ID_W-1:0] req_id_r;
  logic [FAR_REQS-1:0][TXN_TAG_W-1:0] req_tag_r;
  lanes_t [FAR_REQS-1:0] req_operand_r;
  lanes_t [FAR_REQS-1:0] req_cmp_r;
  lanes_t [FAR_REQS-1:0] req_result_r;
  logic [FAR_REQS-1:0][LANES-1:0] req_to_issue_r;
  logic [FAR_REQS-1:0][LANES-1:0] req_pending_r;
  logic [FAR_REQS-1:0] req_active_r;  // its slot is active
  logic [FAR_REQS-1:0] req_error_r;

  // AXI TRANSACTIONS IN FLIGHT
  logic [TXNS-1:0] txn_valid_r;
  logic [TXNS-1:0][FAR_SLOT_W-1:0] txn_slot_r;
  logic [TXNS-1:0][FAR_REQ_W-1:0] txn_entry_r;
  logic [TXNS-1:0][LANE_W-1:0] txn_lane_r;
  logic [TXNS-1:0] txn_wide_r;
  logic [TXNS-1:0] txn_has_r_r;  // returns the old value on R
  logic [TXNS-1:0] txn_sent_r;  // taken by AW/W
  logic [TXNS-1:0] txn_b_done_r;
  logic [TXNS-1:0] txn_r_done_r;
  logic [TXNS-1:0] txn_error_r;
  logic [TXNS-1:0][SEQ_W-1:0] txn_b_seq_r;
  logic [TXNS-1:0][SEQ_W-1:0] txn_r_seq_r;
  logic [FAR_CNT_W-1:0] pending_r;  // between the AW handshake and the last response
  logic [FAR_CNT_W-1:0] pending_nxt;
  logic aw_taken_r;

  // INPUT REGISTER
  logic in_valid_r;
  far_req_t in_r;
  logic [FAR_SLOT_W-1:0] in_slot_r;  // slot reserved when it was taken

  // ISSUE QUEUE, BETWEEN THE CHOICE AND AW/W
  logic [1:0] queue_count_r;
  logic [1:0][FAR_REQ_W-1:0] queue_entry_r;
  logic [1:0][LANE_W-1:0] queue_lane_r;
  logic [1:0][TXN_W-1:0] queue_txn_r;

  // R RESULT, WRITTEN THE CYCLE AFTER ITS MATCH
  logic r_write_r;
  logic [TXN_W-1:0] r_write_txn_r;
  logic [BUS_WORDS-1:0][LANE_BITS-1:0] r_write_data_r;

  // PORT REGISTERS
  logic ready_r;
  logic evt_far_r;  // events registered, so no input reaches an output
  logic evt_drop_error_r;
  logic axi_ready_r;  // B and R taken from cycle 1 on
  logic awvalid_r;
  logic wvalid_r;
  logic [AXI_ID_W-1:0] awid_r;
  logic [ADDR_W-1:0] awaddr_r;
  logic [2:0] awsize_r;
  logic [AXI_ATOP_W-1:0] awatop_r;
  logic [AXI_USER_W-1:0] awuser_r;
  logic [BUS_WORDS-1:0][LANE_BITS-1:0] wdata_r;
  logic [AXI_STRB_W-1:0] wstrb_r;
  logic evict_valid_r;
  logic evict_busy_r;  // one eviction between its request and its done
  logic [BUF_W-1:0] evict_entry_r;
  logic [FAR_SLOT_W-1:0] evict_slot_r;
  logic drop_valid_r;
  drop_t drop_r;
  logic rsp_valid_r;
  amo_rsp_t rsp_r;

  // B AND R, REGISTERED ON ENTRY
  logic b_valid_r;
  logic [AXI_ID_W-1:0] b_id_r;
  logic b_error_r;
  logic r_valid_r;
  logic [AXI_ID_W-1:0] r_id_r;
  logic [BUS_WORDS-1:0][LANE_BITS-1:0] r_data_r;
  logic r_error_r;

  // TAKE
  // I2's offer is late in the cycle, so it is only registered here, and the lowest free
  // slot is reserved with its chunk so that o_tags holds the line from the next cycle.
  // There the request joins the chunk's slot if it has one, and the reserved slot is
  // given back with a wake pulse.
  logic take;
  logic [FAR_SLOTS-1:0] slot_hit;
  logic hit_any;
  logic [FAR_SLOT_W-1:0] hit_slot;
  logic [FAR_SLOT_W-1:0] free_slot;
  logic [FAR_REQ_W-1:0] free_entry;
  logic joins;  // the request in the input register joins an existing slot
  logic [FAR_SLOT_W-1:0] in_slot;
  logic in_wide;
  logic [LANES-1:0] in_lanes;

  assign take = i_req_valid && o_req_ready;

  always_comb begin
    hit_slot  = '0;
    free_slot = '0;
    for (int s = FAR_SLOTS - 1; s >= 0; s--) begin
      slot_hit[s] = slot_state_r[s] != SLOT_FREE && slot_state_r[s] != SLOT_RESERVED
                 && slot_chunk_r[s] == in_r.req.chunk;
      if (slot_hit[s]) hit_slot = FAR_SLOT_W'(s);
      if (slot_state_r[s] == SLOT_FREE) free_slot = FAR_SLOT_W'(s);
    end
    hit_any = |slot_hit;

    free_entry = '0;
    for (int e = FAR_REQS - 1; e >= 0; e--) begin
      if (!req_valid_r[e]) free_entry = FAR_REQ_W'(e);
    end
  end

  assign joins   = in_valid_r && hit_any;
  assign in_slot = hit_any ? hit_slot : in_slot_r;
  assign in_wide = is_wide_type(in_r.req.amo_type);

  // whole lanes are checked at decode, so the first byte of a lane stands for it
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      in_lanes[l] = in_wide ? (l % 2 == 0) && in_r.req.mask[8*(l/2)] : in_r.req.mask[4*l];
    end
  end

  // ISSUE CHOICE
  // The oldest entry whose slot is active issues its lowest lane. Entries of one slot are
  // all eligible or none, so the lanes of one chunk reach AXI in the order they were taken.
  // The choice only clears its lane and enters a queue of two, which AW/W empty, so no
  // AXI ready and no lane encoder lies on the path through the age compare.
  logic [FAR_REQS-1:0] eligible;
  logic [FAR_REQS-1:0] pick;
  logic [FAR_REQS-1:0][LANES-1:0] lowest;  // lowest lane to issue, one-hot
  logic [FAR_REQ_W-1:0] pick_entry;
  logic [LANE_W-1:0] pick_lane;
  logic can_load;
  logic [TXN_W-1:0] free_txn;
  logic txn_room;
  logic issue;
  logic load;

  always_comb begin
    for (int e = 0; e < FAR_REQS; e++) begin
      eligible[e] = req_valid_r[e] && |req_to_issue_r[e] && req_active_r[e];
      lowest[e]   = req_to_issue_r[e] & ~(req_to_issue_r[e] - 1'b1);
    end
    for (int e = 0; e < FAR_REQS; e++) begin
      pick[e] = eligible[e];
      for (int f = 0; f < FAR_REQS; f++) begin
        if (eligible[f] && older_r[f][e]) pick[e] = 1'b0;
      end
    end

    pick_entry = '0;
    for (int e = FAR_REQS - 1; e >= 0; e--) begin
      if (pick[e]) pick_entry = FAR_REQ_W'(e);
    end
    pick_lane = '0;
    for (int l = LANES - 1; l >= 0; l--) begin
      if (lowest[pick_entry][l]) pick_lane = LANE_W'(l);
    end

    free_txn = '0;
    for (int t = TXNS - 1; t >= 0; t--) begin
      if (!txn_valid_r[t]) free_txn = TXN_W'(t);
    end
  end

  assign txn_room = !(&txn_valid_r);
  assign issue    = |pick && txn_room && queue_count_r != 2'd2;
  assign can_load = (!awvalid_r || i_awready) && (!wvalid_r || i_wready);
  assign load     = queue_count_r != 2'd0 && can_load;

  // AXI ENCODING
  logic [LANE_BITS-1:0] x_lo;
  logic [LANE_BITS-1:0] x_hi;
  logic [LANE_BITS-1:0] c_lo;
  logic [LANE_BITS-1:0] c_hi;
  logic enc_wide;
  logic enc_atomic;
  logic enc_signed;
  logic [AXI_ATOP_W-1:0] enc_atop;
  logic [1:0] enc_user_op;
  logic enc_user_signed;
  logic enc_cas;
  logic enc_invert;
  logic [2:0] enc_size;
  logic [ADDR_W-1:0] enc_addr;
  logic [BUS_WORD_W-1:0] enc_word;
  logic [BUS_WORDS-1:0][LANE_BITS-1:0] enc_data;
  logic [BUS_WORDS-1:0] enc_words;

  logic [FAR_REQ_W-1:0] head_entry;
  logic [LANE_W-1:0] head_lane;

  logic [TXN_W-1:0] head_txn;
  logic [FAR_SLOT_W-1:0] head_slot;

  assign head_entry = queue_entry_r[0];
  assign head_lane = queue_lane_r[0];
  assign head_txn = queue_txn_r[0];
  assign head_slot = req_slot_r[head_entry];
  assign x_lo = req_operand_r[head_entry][head_lane];
  assign x_hi = req_operand_r[head_entry][head_lane|LANE_W'(1)];
  assign c_lo = req_cmp_r[head_entry][head_lane];
  assign c_hi = req_cmp_r[head_entry][head_lane|LANE_W'(1)];
  assign enc_wide = is_wide_type(req_amo_type_r[head_entry]);
  assign enc_atomic = req_atomic_r[head_entry];
  assign enc_signed = req_amo_type_r[head_entry] inside {TYPE_S32, TYPE_S64};
  assign enc_addr = {slot_chunk_r[req_slot_r[head_entry]], head_lane, 2'b00};
  assign enc_word = head_lane[BUS_WORD_W-1:0];

  always_comb begin
    logic [AXI_ATOP_W-1:0] base;
    base            = enc_atomic ? ATOP_LOAD : ATOP_STORE;
    enc_atop        = base;
    enc_user_op     = USER_OP_NONE;
    enc_user_signed = 1'b0;
    enc_cas         = 1'b0;
    enc_invert      = 1'b0;
    case (req_amo_op_r[head_entry])
      AMO_ADD: begin
        if (req_amo_type_r[head_entry] == TYPE_F32) enc_user_op = USER_OP_FADD;
        enc_atop[2:0] = ATOP_ADD;
      end
      AMO_MIN:  enc_atop[2:0] = enc_signed ? ATOP_SMIN : ATOP_UMIN;
      AMO_MAX:  enc_atop[2:0] = enc_signed ? ATOP_SMAX : ATOP_UMAX;
      AMO_AND: begin
        enc_atop[2:0] = ATOP_CLR;
        enc_invert    = 1'b1;
      end
      AMO_OR:   enc_atop[2:0] = ATOP_SET;
      AMO_XOR:  enc_atop[2:0] = ATOP_EOR;
      AMO_INC: begin
        enc_user_op     = USER_OP_INC;
        enc_user_signed = enc_signed;
      end
      AMO_DEC: begin
        enc_user_op     = USER_OP_DEC;
        enc_user_signed = enc_signed;
      end
      AMO_EXCH: enc_atop = ATOP_SWAP;
      AMO_CAS: begin
        enc_atop = ATOP_COMPARE;
        enc_cas  = 1'b1;
      end
      default:  ;
    endcase
    enc_size = 3'd2 + 3'(enc_wide) + 3'(enc_cas);
  end

  // Bus words: the lane at its own bytes, and for CAS the swap value in the other half of
  // the window of twice the lane size.
  always_comb begin
    logic [BUS_WORD_W-1:0] swap_word;
    logic [ LANE_BITS-1:0] v_lo;
    logic [ LANE_BITS-1:0] v_hi;
    v_lo      = enc_invert ? ~x_lo : x_lo;
    v_hi      = enc_invert ? ~x_hi : x_hi;
    swap_word = enc_word ^ (enc_wide ? BUS_WORD_W'(2) : BUS_WORD_W'(1));
    enc_data  = '0;
    enc_words = '0;
    for (int k = 0; k < BUS_WORDS; k++) begin
      if (enc_cas) begin
        if (BUS_WORD_W'(k) == enc_word) begin
          enc_data[k]  = c_lo;
          enc_words[k] = 1'b1;
        end else if (enc_wide && BUS_WORD_W'(k) == (enc_word | BUS_WORD_W'(1))) begin
          enc_data[k]  = c_hi;
          enc_words[k] = 1'b1;
        end else if (BUS_WORD_W'(k) == swap_word) begin
          enc_data[k]  = x_lo;
          enc_words[k] = 1'b1;
        end else if (enc_wide && BUS_WORD_W'(k) == (swap_word | BUS_WORD_W'(1))) begin
          enc_data[k]  = x_hi;
          enc_words[k] = 1'b1;
        end
      end else begin
        if (BUS_WORD_W'(k) == enc_word) begin
          enc_data[k]  = v_lo;
          enc_words[k] = 1'b1;
        end else if (enc_wide && BUS_WORD_W'(k) == (enc_word | BUS_WORD_W'(1))) begin
          enc_data[k]  = v_hi;
          enc_words[k] = 1'b1;
        end
      end
    end
  end

  // B AND R MATCH
  // Memory answers each ID in AW order, so a sequence number per slot and channel names
  // the transaction.
  logic [ TXNS-1:0] b_match;
  logic [ TXNS-1:0] r_match;
  logic [TXN_W-1:0] r_txn;

  always_comb begin
    r_txn = '0;
    for (int t = 0; t < TXNS; t++) begin
      b_match[t] = b_valid_r && txn_valid_r[t] && txn_sent_r[t] && !txn_b_done_r[t]
                && txn_slot_r[t] == b_id_r && txn_b_seq_r[t] == b_expect_r[b_id_r];
      r_match[t] = r_valid_r && txn_valid_r[t] && txn_sent_r[t] && txn_has_r_r[t]
                && !txn_r_done_r[t] && txn_slot_r[t] == r_id_r
                && txn_r_seq_r[t] == r_expect_r[r_id_r];
    end
    for (int t = TXNS - 1; t >= 0; t--) begin
      if (r_match[t]) r_txn = TXN_W'(t);
    end
  end

  // COMPLETION
  // One finished transaction is retired per cycle, which keeps one lane update per cycle.
  // Each transaction has one B, so retiring keeps up with issue.
  logic [TXNS-1:0] finished;
  logic retire;
  logic [TXN_W-1:0] retire_txn;

  always_comb begin
    retire_txn = '0;
    for (int t = 0; t < TXNS; t++) begin
      finished[t] = txn_valid_r[t] && txn_b_done_r[t] && (txn_r_done_r[t] || !txn_has_r_r[t]);
    end
    for (int t = TXNS - 1; t >= 0; t--) begin
      if (finished[t]) retire_txn = TXN_W'(t);
    end
  end

  assign retire = |finished;

  // PENDING COUNT
  // Both ends are seen one cycle late, the AW handshake from a register and the last
  // response at its match. The event is the next count, so in each cycle it gives the
  // transactions whose AW handshake came before that cycle and whose last response did
  // not. A B and an R can end two transactions.
  logic end_b;
  logic end_r;

  assign end_b = |(b_match & (txn_r_done_r | ~txn_has_r_r | r_match));
  assign end_r = |(r_match & txn_b_done_r);
  assign pending_nxt = pending_r + FAR_CNT_W'(aw_taken_r) - FAR_CNT_W'(end_b) - FAR_CNT_W'(end_r);

  // ERROR EVENT
  // An AXI atomic counts at its first response with an error, in the match cycle, which is
  // one cycle after that response's handshake. The registers add the event as it comes. A B
  // and an R of two transactions can both count in one cycle.
  logic [TXNS-1:0] b_error_new;
  logic [TXNS-1:0] r_error_new;

  assign b_error_new = b_error_r ? b_match & ~txn_error_r : '0;
  assign r_error_new = r_error_r ? r_match & ~txn_error_r & ~b_error_new : '0;

  // RESPONSES
  logic [FAR_REQS-1:0] req_done;
  logic [FAR_REQS-1:0] req_failed;
  logic rsp_load;
  logic [FAR_REQ_W-1:0] done_entry;

  always_comb begin
    done_entry = '0;
    for (int e = 0; e < FAR_REQS; e++) begin
      req_done[e]   = req_valid_r[e] && !(|req_to_issue_r[e]) && !(|req_pending_r[e]);
      req_failed[e] = req_valid_r[e] && slot_state_r[req_slot_r[e]] == SLOT_FAILED;
    end
    for (int e = FAR_REQS - 1; e >= 0; e--) begin
      if (req_done[e]) done_entry = FAR_REQ_W'(e);
    end
  end

  assign rsp_load = |req_done && (!rsp_valid_r || i_rsp_ready);

  logic drop_ok;

  assign drop_ok = i_drop_done_valid && !i_drop_done.error;

  // SLOT RELEASE
  logic [FAR_SLOTS-1:0] slot_used;
  logic [FAR_SLOTS-1:0] slot_release;

  always_comb begin
    slot_used = '0;
    for (int e = 0; e < FAR_REQS; e++) begin
      if (req_valid_r[e]) slot_used[req_slot_r[e]] = 1'b1;
    end
    for (int s = 0; s < FAR_SLOTS; s++) begin
      slot_release[s] = (slot_state_r[s] == SLOT_ACTIVE || slot_state_r[s] == SLOT_FAILED)
                      && !slot_used[s] && !(joins && hit_slot == FAR_SLOT_W'(s));
    end
  end

  // EVICTION AND DROP CHOICE
  logic [FAR_SLOT_W-1:0] evict_pick;
  logic evict_any;
  logic evict_load;
  logic [FAR_SLOT_W-1:0] drop_pick;
  logic drop_any;
  logic drop_load;

  always_comb begin
    evict_pick = '0;
    drop_pick  = '0;
    evict_any  = 1'b0;
    drop_any   = 1'b0;
    for (int s = FAR_SLOTS - 1; s >= 0; s--) begin
      if (slot_state_r[s] == SLOT_EVICT) begin
        evict_pick = FAR_SLOT_W'(s);
        evict_any  = 1'b1;
      end
      if (slot_state_r[s] == SLOT_DROP) begin
        drop_pick = FAR_SLOT_W'(s);
        drop_any  = 1'b1;
      end
    end
  end

  assign evict_load = evict_any && !evict_busy_r;
  assign drop_load  = drop_any && (!drop_valid_r || i_drop_ready);

  // NEXT READY
  // A request taken in the next cycle needs a free slot then and a free entry the cycle
  // after, so one more of each is kept while this cycle's take is still on its way.
  logic [FAR_REQS-1:0] entry_free_nxt;
  logic [FAR_SLOTS-1:0] slot_free_nxt;
  logic entry_room;
  logic slot_room;

  always_comb begin
    entry_free_nxt = ~req_valid_r;
    if (in_valid_r) entry_free_nxt[free_entry] = 1'b0;
    if (rsp_load) entry_free_nxt[done_entry] = 1'b1;
    for (int s = 0; s < FAR_SLOTS; s++) begin
      slot_free_nxt[s] = slot_state_r[s] == SLOT_FREE || slot_release[s]
                       || (slot_state_r[s] == SLOT_RESERVED && joins);
    end
  end

  assign entry_room = (entry_free_nxt & (entry_free_nxt - 1'b1)) != '0
                    || (|entry_free_nxt && !take);
  assign slot_room = (slot_free_nxt & (slot_free_nxt - 1'b1)) != '0 || (|slot_free_nxt && !take);

  // SLOT REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_state_r <= '{default: SLOT_FREE};
      b_issue_r    <= '0;
      r_issue_r    <= '0;
      b_expect_r   <= '0;
      r_expect_r   <= '0;
      wake_r       <= '0;
    end else begin
      for (int s = 0; s < FAR_SLOTS; s++) begin
        case (slot_state_r[s])
          SLOT_FREE: if (take && free_slot == FAR_SLOT_W'(s)) slot_state_r[s] <= SLOT_RESERVED;
          SLOT_RESERVED: begin
            if (joins) slot_state_r[s] <= SLOT_FREE;
            else slot_state_r[s] <= in_r.buf_hit ? SLOT_EVICT : SLOT_DROP;
          end
          SLOT_EVICT:
          if (evict_load && evict_pick == FAR_SLOT_W'(s)) slot_state_r[s] <= SLOT_EVICT_WAIT;
          SLOT_EVICT_WAIT: begin
            if (i_evict_done_valid && evict_busy_r && evict_slot_r == FAR_SLOT_W'(s)) begin
              slot_state_r[s] <= SLOT_DROP;
            end
          end
          SLOT_DROP:
          if (drop_load && drop_pick == FAR_SLOT_W'(s)) slot_state_r[s] <= SLOT_DROP_WAIT;
          SLOT_DROP_WAIT: begin
            if (i_drop_done_valid && i_drop_done.slot == FAR_SLOT_W'(s)) begin
              slot_state_r[s] <= i_drop_done.error ? SLOT_FAILED : SLOT_ACTIVE;
            end
          end
          SLOT_ACTIVE, SLOT_FAILED: if (slot_release[s]) slot_state_r[s] <= SLOT_FREE;
          default: slot_state_r[s] <= SLOT_FREE;
        endcase
        wake_r[s] <= slot_release[s] || (slot_state_r[s] == SLOT_RESERVED && joins);
      end

      if (load) begin
        b_issue_r[head_slot] <= b_issue_r[head_slot] + 1'b1;
        if (enc_atomic) r_issue_r[head_slot] <= r_issue_r[head_slot] + 1'b1;
      end
      if (|b_match) b_expect_r[b_id_r] <= b_expect_r[b_id_r] + 1'b1;
      if (|r_match) r_expect_r[r_id_r] <= r_expect_r[r_id_r] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      slot_chunk_r[free_slot] <= i_req.req.chunk;
      slot_entry_r[free_slot] <= i_req.buf_entry;
      in_r                    <= i_req;
      in_slot_r               <= free_slot;
    end
  end

  // REQUEST REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r    <= '0;
      req_active_r   <= '0;
      req_to_issue_r <= '0;
      req_pending_r  <= '0;
    end else begin
      for (int e = 0; e < FAR_REQS; e++) begin
        if (drop_ok && req_slot_r[e] == i_drop_done.slot) req_active_r[e] <= 1'b1;
      end
      if (in_valid_r) begin
        req_active_r[free_entry]   <= slot_state_r[in_slot] == SLOT_ACTIVE
                                   || (drop_ok && i_drop_done.slot == in_slot);
        req_valid_r[free_entry] <= 1'b1;
        req_to_issue_r[free_entry] <= in_lanes;
        req_pending_r[free_entry] <= in_lanes;
      end
      for (int e = 0; e < FAR_REQS; e++) begin
        if (issue && pick[e]) req_to_issue_r[e] <= req_to_issue_r[e] & ~lowest[e];
      end
      if (retire) req_pending_r[txn_entry_r[retire_txn]][txn_lane_r[retire_txn]] <= 1'b0;
      for (int e = 0; e < FAR_REQS; e++) begin
        if (req_failed[e]) begin
          req_to_issue_r[e] <= '0;
          req_pending_r[e]  <= '0;
        end
      end
      if (rsp_load) req_valid_r[done_entry] <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      for (int f = 0; f < FAR_REQS; f++) begin
        older_r[f][free_entry] <= 1'b1;
        older_r[free_entry][f] <= 1'b0;
      end
      req_slot_r[free_entry]     <= in_slot;
      req_atomic_r[free_entry]   <= in_r.req.op == REQ_ATOMIC;
      req_amo_op_r[free_entry]   <= in_r.req.amo_op;
      req_amo_type_r[free_entry] <= in_r.req.amo_type;
      req_acquire_r[free_entry]  <= in_r.req.sem[0];
      req_scope_r[free_entry]    <= in_r.req.scope;
      req_id_r[free_entry]       <= in_r.req.id;
      req_tag_r[free_entry]      <= in_r.req.tag;
      req_operand_r[free_entry]  <= in_r.req.data;
      req_cmp_r[free_entry]      <= in_r.req.cmp;
    end
  end

  // Error and result bits are written by allocation, retire and R in one place.
  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      req_error_r[free_entry]  <= 1'b0;
      req_result_r[free_entry] <= '0;
    end
    if (retire && txn_error_r[retire_txn]) req_error_r[txn_entry_r[retire_txn]] <= 1'b1;
    for (int e = 0; e < FAR_REQS; e++) begin
      if (req_failed[e]) req_error_r[e] <= 1'b1;
    end
    if (r_write_r) begin
      req_result_r[txn_entry_r[r_write_txn_r]][txn_lane_r[r_write_txn_r]] <=
          r_write_data_r[txn_lane_r[r_write_txn_r][BUS_WORD_W-1:0]];
      if (txn_wide_r[r_write_txn_r]) begin
        req_result_r[txn_entry_r[r_write_txn_r]][txn_lane_r[r_write_txn_r]|LANE_W'(1)] <=
            r_write_data_r[txn_lane_r[r_write_txn_r][BUS_WORD_W-1:0]|BUS_WORD_W'(1)];
      end
    end
  end

  // TRANSACTION REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      txn_valid_r <= '0;
      aw_taken_r  <= 1'b0;
      pending_r   <= '0;
    end else begin
      if (issue) txn_valid_r[free_txn] <= 1'b1;
      if (retire) txn_valid_r[retire_txn] <= 1'b0;
      aw_taken_r <= o_awvalid && i_awready;
      pending_r  <= pending_nxt;
    end
  end

  // A transaction takes its table entry at its choice, and its fields and sequence
  // numbers are written when AW/W take it from the queue, which is the order memory sees.
  always_ff @(posedge i_clk) begin
    if (issue) begin
      txn_sent_r[free_txn]   <= 1'b0;
      txn_b_done_r[free_txn] <= 1'b0;
      txn_r_done_r[free_txn] <= 1'b0;
      txn_error_r[free_txn]  <= 1'b0;
    end
    if (load) begin
      txn_sent_r[head_txn]  <= 1'b1;
      txn_slot_r[head_txn]  <= head_slot;
      txn_entry_r[head_txn] <= head_entry;
      txn_lane_r[head_txn]  <= head_lane;
      txn_wide_r[head_txn]  <= enc_wide;
      txn_has_r_r[head_txn] <= enc_atomic;
      txn_b_seq_r[head_txn] <= b_issue_r[head_slot];
      txn_r_seq_r[head_txn] <= r_issue_r[head_slot];
    end
    for (int t = 0; t < TXNS; t++) begin
      if (b_match[t]) begin
        txn_b_done_r[t] <= 1'b1;
        if (b_error_r) txn_error_r[t] <= 1'b1;
      end
      if (r_match[t]) begin
        txn_r_done_r[t] <= 1'b1;
        if (r_error_r) txn_error_r[t] <= 1'b1;
      end
    end
  end

  // AXI REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r     <= 1'b0;
      wvalid_r      <= 1'b0;
      axi_ready_r   <= 1'b0;
      b_valid_r     <= 1'b0;
      r_valid_r     <= 1'b0;
      r_write_r     <= 1'b0;
      queue_count_r <= '0;
      in_valid_r    <= 1'b0;
    end else begin
      axi_ready_r <= 1'b1;
      if (load) begin
        awvalid_r <= 1'b1;
        wvalid_r  <= 1'b1;
      end else begin
        if (i_awready) awvalid_r <= 1'b0;
        if (i_wready) wvalid_r <= 1'b0;
      end
      b_valid_r <= i_bvalid && o_bready;
      r_valid_r <= i_rvalid && o_rready;
      r_write_r <= |r_match;
      queue_count_r <= queue_count_r + 2'(issue) - 2'(load);
      in_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      queue_entry_r[0] <= queue_entry_r[1];
      queue_lane_r[0]  <= queue_lane_r[1];
      queue_txn_r[0]   <= queue_txn_r[1];
    end
    if (issue) begin
      queue_entry_r[queue_count_r-2'(load)] <= pick_entry;
      queue_lane_r[queue_count_r-2'(load)]  <= pick_lane;
      queue_txn_r[queue_count_r-2'(load)]   <= free_txn;
    end
    if (load) begin
      awid_r   <= head_slot;
      awaddr_r <= enc_addr;
      awsize_r <= enc_size;
      awatop_r <= enc_atop;
      awuser_r <= {enc_user_signed, enc_user_op, req_scope_r[head_entry]};
      wdata_r  <= enc_data;
      for (int k = 0; k < BUS_WORDS; k++) begin
        wstrb_r[4*k+:4] <= {4{enc_words[k]}};
      end
    end
    b_id_r    <= i_bid;
    b_error_r <= i_bresp[1];
    r_id_r    <= i_rid;
    r_data_r  <= i_rdata;
    r_error_r <= i_rresp[1];
    r_write_txn_r  <= r_txn;
    r_write_data_r <= r_data_r;
  end

  // EVICTION, DROP AND RESPONSE REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_valid_r    <= 1'b0;
      evict_busy_r     <= 1'b0;
      drop_valid_r     <= 1'b0;
      rsp_valid_r      <= 1'b0;
      ready_r          <= 1'b0;
      evt_far_r        <= 1'b0;
      evt_drop_error_r <= 1'b0;
    end else begin
      evt_far_r        <= load;  // the AW is valid from the next cycle
      evt_drop_error_r <= i_drop_done_valid && i_drop_done.error;
      if (evict_load) begin
        evict_valid_r <= 1'b1;
        evict_busy_r  <= 1'b1;
      end else begin
        if (i_evict_ready) evict_valid_r <= 1'b0;
        if (i_evict_done_valid) evict_busy_r <= 1'b0;
      end
      if (drop_load) drop_valid_r <= 1'b1;
      else if (i_drop_ready) drop_valid_r <= 1'b0;
      if (rsp_load) rsp_valid_r <= 1'b1;
      else if (i_rsp_ready) rsp_valid_r <= 1'b0;
      ready_r <= entry_room && slot_room;
    end
  end

  always_ff @(posedge i_clk) begin
    if (evict_load) begin
      evict_entry_r <= slot_entry_r[evict_pick];
      evict_slot_r  <= evict_pick;
    end
    if (drop_load) begin
      drop_r.slot  <= drop_pick;
      drop_r.chunk <= slot_chunk_r[drop_pick];
    end
    if (rsp_load) begin
      rsp_r.rsp.op <= req_atomic_r[done_entry] ? bzm_pkg::RSP_READ_DATA : bzm_pkg::RSP_WRITE_ACK;
      rsp_r.rsp.id <= req_id_r[done_entry];
      rsp_r.rsp.tag <= req_tag_r[done_entry];
      rsp_r.rsp.data <= req_atomic_r[done_entry] && !req_error_r[done_entry]
                      ? req_result_r[done_entry] : '0;
      rsp_r.rsp.error <= req_error_r[done_entry];
      rsp_r.acquire <= req_acquire_r[done_entry];
      rsp_r.scope <= req_scope_r[done_entry];
    end
  end

  // OUTPUTS
  always_comb begin
    for (int s = 0; s < FAR_SLOTS; s++) begin
      o_tags[s].valid = slot_state_r[s] != SLOT_FREE;
      o_tags[s].chunk = slot_chunk_r[s];
    end
    o_busy_ids = '0;
    for (int e = 0; e < FAR_REQS; e++) begin
      if (req_valid_r[e]) o_busy_ids[req_id_r[e]] = 1'b1;
    end
    if (in_valid_r) o_busy_ids[in_r.req.id] = 1'b1;
    if (rsp_valid_r) o_busy_ids[rsp_r.rsp.id] = 1'b1;
  end

  assign o_req_ready      = ready_r;
  assign o_wake           = wake_r;
  assign o_evict_valid    = evict_valid_r;
  assign o_evict_entry    = evict_entry_r;
  assign o_drop_valid     = drop_valid_r;
  assign o_drop           = drop_r;
  assign o_rsp_valid      = rsp_valid_r;
  assign o_rsp            = rsp_r;

  assign o_awvalid        = awvalid_r;
  assign o_awid           = awid_r;
  assign o_awaddr         = awaddr_r;
  assign o_awlen          = '0;
  assign o_awsize         = awsize_r;
  assign o_awburst        = AXI_BURST_INCR;
  assign o_awcache        = AXI_CACHE;
  assign o_awprot         = AXI_PROT;
  assign o_awatop         = awatop_r;
  assign o_awuser         = awuser_r;
  assign o_wvalid         = wvalid_r;
  assign o_wdata          = wdata_r;
  assign o_wstrb          = wstrb_r;
  assign o_wlast          = 1'b1;
  assign o_bready         = axi_ready_r;
  assign o_rready         = axi_ready_r;

  assign o_evt_far        = evt_far_r;
  assign o_evt_pending    = pending_nxt;
  assign o_evt_far_error  = FAR_ERR_W'(|b_error_new) + FAR_ERR_W'(|r_error_new);
  assign o_evt_drop_error = evt_drop_error_r;

  // Fields checked before the far engine, byte mask bits inside a lane, and the low
  // response bit, since EXOKAY is taken as OKAY.
  logic unused_inputs;
  assign unused_inputs = ^{in_r.req.cls, in_r.req.sem[1], in_r.req.policy, in_r.req.rel_error,
                           in_r.req.mask, in_r.buf_entry, i_rlast, i_evict_done_entry, i_bresp[0],
                           i_rresp[0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [FAR_SLOTS-1:0] slot_dup;
  logic [FAR_SLOTS-1:0] slot_is_free;
  logic [FAR_SLOTS-1:0] slot_is_reserved;

  always_comb begin
    slot_dup = '0;
    for (int s = 0; s < FAR_SLOTS; s++) begin
      slot_is_free[s]     = slot_state_r[s] == SLOT_FREE;
      slot_is_reserved[s] = slot_state_r[s] == SLOT_RESERVED;
    end
    for (int s = 0; s < FAR_SLOTS; s++) begin
      for (int u = s + 1; u < FAR_SLOTS; u++) begin
        if (slot_state_r[s] != SLOT_FREE && slot_state_r[u] != SLOT_FREE
            && slot_state_r[s] != SLOT_RESERVED && slot_state_r[u] != SLOT_RESERVED
            && slot_chunk_r[s] == slot_chunk_r[u])
          slot_dup[s] = 1'b1;
      end
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
      {o_awid, o_awaddr, o_awsize, o_awatop, o_awuser}
  ))
  else $error("bzm_amo_far: AW changed before it was accepted");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      {o_wdata, o_wstrb}
  ))
  else $error("bzm_amo_far: W changed before it was accepted");
  a_far_event_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_far |-> o_awvalid)
  else $error("bzm_amo_far: AXI atomic event without its AW");
  a_far_event_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_awvalid && !i_awready |=> !o_evt_far)
  else $error("bzm_amo_far: AXI atomic event on a stalled AW");
  a_evict_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_evict_valid && !i_evict_ready |=> o_evict_valid && $stable(
      o_evict_entry
  ))
  else $error("bzm_amo_far: eviction changed before it was taken");
  a_drop_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drop_valid && !i_drop_ready |=> o_drop_valid && $stable(
      o_drop
  ))
  else $error("bzm_amo_far: drop changed before it was taken");
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
      o_rsp
  ))
  else $error("bzm_amo_far: response changed before it was taken");
  a_pending_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_nxt <= FAR_CNT_W'($countones(
      txn_valid_r & txn_sent_r
  )))
  else $error("bzm_amo_far: more AXI atomics pending than sent and unretired");
  a_one_slot_per_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_dup == '0)
  else $error("bzm_amo_far: two slots hold one chunk");
  a_id_per_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> slot_state_r[o_awid] == SLOT_ACTIVE && chunk_of(
      o_awaddr
  ) == slot_chunk_r[o_awid])
  else $error("bzm_amo_far: AW of a chunk under another slot's ID or before its drop");
  a_b_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> $onehot(b_match))
  else $error("bzm_amo_far: B matches no transaction in flight");
  a_r_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_valid_r |-> $onehot(r_match))
  else $error("bzm_amo_far: R matches no transaction in flight");
  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> i_rlast)
  else $error("bzm_amo_far: R of an atomic without RLAST");
  a_take_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> slot_state_r[free_slot] == SLOT_FREE)
  else $error("bzm_amo_far: request taken without a free slot");
  a_entry_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_valid_r |-> !req_valid_r[free_entry])
  else $error("bzm_amo_far: request registered without a free entry");
  a_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (in_valid_r ? slot_state_r[in_slot_r] == SLOT_RESERVED && $onehot(
      slot_is_reserved
  ) : slot_is_reserved == '0))
  else $error("bzm_amo_far: reserved slot without its request");
  a_take_far :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> i_req.req.cls == CLASS_FAR && (i_req.req.op == REQ_ATOMIC || i_req.req.op == REQ_REDUCE))
  else $error("bzm_amo_far: request that is not a far atomic");
  a_evict_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict_done_valid |-> evict_busy_r && !evict_valid_r && i_evict_done_entry == evict_entry_r)
  else $error("bzm_amo_far: eviction done without its request");
  a_drop_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drop_done_valid |-> slot_state_r[i_drop_done.slot] == SLOT_DROP_WAIT)
  else $error("bzm_amo_far: drop answer for a slot that sent none");
  a_wake_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wake & ~slot_is_free) == '0)
  else $error("bzm_amo_far: wake of a slot still in use");

  c_outstanding_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &txn_valid_r);
  c_drop_failed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_drop_error);
  c_join :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) joins);
`endif

endmodule
