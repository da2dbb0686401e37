// Point of order of the atomic unit: conflict check of one request per cycle and the hold queue.
module bzm_amo_hold
  import bzm_amo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REQUEST STAGE
    input  logic     i_dec_valid,
    output logic     o_dec_ready,
    input  amo_req_t i_dec,

    // CHUNK BUFFER
    input  buf_tag_t [BUF_ENTRIES-1:0] i_buf_tags,
    input  logic     [BUF_ENTRIES-1:0] i_buf_wake,
    input  logic     [BUF_ENTRIES-1:0] i_buf_fail,
    output logic                       o_alloc_valid,
    output chunk_t                     o_alloc_chunk,
    output logic                       o_alloc_wb,
    input  logic                       i_alloc_ok,
    input  logic     [      BUF_W-1:0] i_alloc_entry,
    output logic                       o_clean_valid,
    output logic     [      BUF_W-1:0] o_clean_entry,
    output logic                       o_free_valid,
    output logic     [      BUF_W-1:0] o_free_entry,

    // FAR ENGINE STATE
    input far_tag_t [FAR_SLOTS-1:0] i_far_tags,
    input logic     [FAR_SLOTS-1:0] i_far_wake,

    // DOWNSTREAM STATE
    input logic [BUCKETS-1:0] i_bucket_block,

    // OUTPUTS OF I2
    output logic      o_pass_valid,
    input  logic      i_pass_ready,
    output amo_req_t  o_pass,
    output logic      o_local_valid,
    input  logic      i_local_ready,
    output local_op_t o_local,
    output logic      o_far_valid,
    input  logic      i_far_ready,
    output far_req_t  o_far,
    output logic      o_rsp_valid,
    input  logic      i_rsp_ready,
    output rsp_t      o_rsp,

    // STATUS AND EVENTS
    output logic [REQUESTERS-1:0] o_held_ids,
    output logic                  o_evt_hold,
    output logic                  o_evt_buf_hit,
    output logic                  o_evt_buf_miss
);

  localparam int unsigned WAIT_INDEX_W = 6;
  localparam int unsigned REQ_BITS = $bits(amo_req_t);

  typedef enum logic [2:0] {
    WAIT_LINE,  // an older held request of the line
    WAIT_BUF,  // a buffer entry's fetch, write or operations
    WAIT_FAR,  // a far slot of the line
    WAIT_BUCKET,  // a unit request waiting on the line's bucket
    WAIT_ALLOC  // a buffer entry to allocate
  } wait_e;

  typedef enum logic [2:0] {
    GO_PASS,
    GO_LOCAL,
    GO_FAR,
    GO_ERROR,
    GO_HOLD
  } go_e;

  // HELD ENTRIES
  logic [HOLD_ENTRIES-1:0] valid_r;
  logic [HOLD_ENTRIES-1:0] valid_nxt;
  logic [LINE_W-1:0] line_r[HOLD_ENTRIES];
  logic [REQ_ID_W-1:0] id_r[HOLD_ENTRIES];
  wait_e kind_r[HOLD_ENTRIES];
  logic [WAIT_INDEX_W-1:0] index_r[HOLD_ENTRIES];
  logic [HOLD_ENTRIES-1:0] woken_r;
  logic [HOLD_ENTRIES-1:0] woken_nxt;
  logic [HOLD_ENTRIES-1:0] fetch_wait_r;  // an atomic waiting for a fetch
  logic [HOLD_ENTRIES-1:0] failed_r;  // that fetch failed
  logic [HOLD_ENTRIES-1:0] failed_nxt;
  logic [HOLD_ENTRIES-1:0] half_r;  // chunk of the line
  logic [HOLD_ENTRIES-1:0] local_r;  // a local atomic
  logic [HOLD_ENTRIES-1:0] before_r[HOLD_ENTRIES];  // older entries of the same line
  logic [HOLD_ENTRIES-1:0] older_r[HOLD_ENTRIES];  // every older entry

  // RETRY
  logic retry_r;  // the RAM output holds a woken entry for I2
  logic [HOLD_W-1:0] retry_slot_r;
  logic [HOLD_ENTRIES-1:0] first;
  logic [HOLD_ENTRIES-1:0] retrying;
  logic [HOLD_ENTRIES-1:0] eligible;
  logic [HOLD_ENTRIES-1:0] oldest;
  logic pick_valid;
  logic [HOLD_W-1:0] pick_slot;
  logic pick;
  logic [REQ_BITS-1:0] ram_rdata;

  // CANDIDATE OF I2
  logic candidate_valid;
  amo_req_t candidate;
  logic [LINE_W-1:0] candidate_line;
  logic candidate_plain;
  logic candidate_fence;
  logic candidate_failed;
  logic [HOLD_ENTRIES-1:0] line_eq;
  logic line_held;

  // BUFFER AND FAR COMPARES
  logic [BUF_ENTRIES-1:0] buf_line;
  logic [BUF_ENTRIES-1:0] buf_chunk;
  logic [BUF_ENTRIES-1:0] buf_block;
  logic [BUF_ENTRIES-1:0] buf_dirty;
  logic [FAR_SLOTS-1:0] far_line;
  logic hit;
  logic [BUF_W-1:0] hit_entry;
  logic [BUF_W-1:0] block_entry;
  logic [BUF_W-1:0] dirty_entry;
  logic [FAR_SLOT_W-1:0] far_slot;
  logic [BUCKET_W-1:0] bucket;

  // DECISION
  go_e go;
  wait_e go_kind;
  logic [WAIT_INDEX_W-1:0] go_index;
  logic go_fetch_wait;
  logic go_alloc;
  logic go_clean;
  logic go_free;
  logic room;
  logic [HOLD_W-1:0] free_slot;
  logic dest_ready;
  logic fire;
  logic insert;
  logic update;
  logic leave;
  logic stalled_head;

  // ELIGIBLE ENTRIES
  // The next request of a line can be picked while the one ahead of it is retried, as
  // if that one leaves, so a line drains one request per cycle. When it stays, the
  // request picked behind it is held again in I2 without effect.
  always_comb begin
    retrying = '0;
    if (retry_r) begin
      retrying[retry_slot_r] = 1'b1;
    end
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      first[i] = (before_r[i] & valid_r) == '0;
      eligible[i] = valid_r[i] && (before_r[i] & valid_r & ~retrying) == '0 && !retrying[i] &&
                    (failed_r[i] || woken_r[i] || kind_r[i] == WAIT_LINE ||
                     (kind_r[i] == WAIT_BUCKET &&
                      !i_bucket_block[index_r[i][BUCKET_W-1:0]]) ||
                     (kind_r[i] == WAIT_ALLOC && i_alloc_ok));
    end
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      oldest[i] = eligible[i] && (eligible & older_r[i]) == '0;
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick_slot  = '0;
    for (int i = HOLD_ENTRIES - 1; i >= 0; i--) begin
      if (oldest[i]) begin
        pick_valid = 1'b1;
        pick_slot  = HOLD_W'(i);
      end
    end
  end

  // CANDIDATE
  // A woken entry takes I2 ahead of the stage. The head keeps I2 while an output
  // it chose has not taken it, so its request does not wait behind retries.
  assign candidate_valid = retry_r || i_dec_valid;
  assign candidate = retry_r ? amo_req_t'(ram_rdata) : i_dec;
  assign candidate_line = line_of(candidate.chunk);
  assign candidate_plain = candidate.cls == CLASS_PASS &&
                      (candidate.op == REQ_READ || candidate.op == REQ_WRITE || candidate.op == REQ_DROP);
  assign candidate_fence = candidate.cls == CLASS_PASS && !candidate_plain;
  assign candidate_failed = retry_r && failed_r[retry_slot_r];
  assign bucket = bucket_of(candidate_line);

  // Only the head can meet older held requests of its line; a retried entry is the
  // oldest of its line by choice.
  always_comb begin
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      line_eq[i] = valid_r[i] && line_r[i] == candidate_line;
    end
  end
  assign line_held = !retry_r && |line_eq;

  // BUFFER AND FAR COMPARES
  always_comb begin
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      buf_line[e] = i_buf_tags[e].valid && line_of(i_buf_tags[e].chunk) == candidate_line;
      buf_chunk[e] = buf_line[e] && i_buf_tags[e].chunk[0] == candidate.chunk[0];
      buf_block[e] = buf_line[e] && (i_buf_tags[e].fetching || i_buf_tags[e].dirty ||
                                     i_buf_tags[e].busy || i_buf_tags[e].writing);
      buf_dirty[e] = buf_line[e] && i_buf_tags[e].dirty;
    end
    for (int s = 0; s < FAR_SLOTS; s++) begin
      far_line[s] = i_far_tags[s].valid && line_of(i_far_tags[s].chunk) == candidate_line;
    end
  end

  always_comb begin
    hit_entry   = '0;
    block_entry = '0;
    dirty_entry = '0;
    far_slot    = '0;
    for (int e = BUF_ENTRIES - 1; e >= 0; e--) begin
      if (buf_chunk[e]) begin
        hit_entry = BUF_W'(e);
      end
      if (buf_block[e]) begin
        block_entry = BUF_W'(e);
      end
      if (buf_dirty[e]) begin
        dirty_entry = BUF_W'(e);
      end
    end
    for (int s = FAR_SLOTS - 1; s >= 0; s--) begin
      if (far_line[s]) begin
        far_slot = FAR_SLOT_W'(s);
      end
    end
  end
  assign hit = |buf_chunk;

  // DECISION
  always_comb begin
    go            = GO_HOLD;
    go_kind       = WAIT_LINE;
    go_index      = '0;
    go_fetch_wait = 1'b0;
    go_alloc      = 1'b0;
    go_clean      = 1'b0;
    go_free       = 1'b0;

    if (candidate_fence) begin
      go = GO_PASS;
    end else if (retry_r && !first[retry_slot_r]) begin
      go_kind = WAIT_LINE;
    end else if (candidate_failed) begin
      go = GO_ERROR;
    end else if (line_held) begin
      go_kind = WAIT_LINE;
    end else if (candidate.cls == CLASS_FAR) begin
      if (hit && (i_buf_tags[hit_entry].fetching || i_buf_tags[hit_entry].busy)) begin
        go_kind  = WAIT_BUF;
        go_index = WAIT_INDEX_W'(hit_entry);
      end else begin
        go = GO_FAR;
      end
    end else if (|far_line) begin
      go_kind  = WAIT_FAR;
      go_index = WAIT_INDEX_W'(far_slot);
    end else if (candidate_plain) begin
      if (|buf_block) begin
        go_kind  = WAIT_BUF;
        go_index = WAIT_INDEX_W'(block_entry);
        go_clean = |buf_dirty;
      end else if (i_bucket_block[bucket]) begin
        go_kind  = WAIT_BUCKET;
        go_index = WAIT_INDEX_W'(bucket);
      end else begin
        go      = GO_PASS;
        go_free = hit && (candidate.op == REQ_WRITE || candidate.op == REQ_DROP);
      end
    end else if (hit) begin
      if (i_buf_tags[hit_entry].fetching) begin
        go_kind       = WAIT_BUF;
        go_index      = WAIT_INDEX_W'(hit_entry);
        go_fetch_wait = 1'b1;
      end else begin
        go = GO_LOCAL;
      end
    end else if (i_alloc_ok) begin
      go_kind       = WAIT_BUF;
      go_index      = WAIT_INDEX_W'(i_alloc_entry);
      go_fetch_wait = 1'b1;
      go_alloc      = 1'b1;
    end else begin
      go_kind = WAIT_ALLOC;
    end
  end

  // FREE SLOT
  always_comb begin
    free_slot = '0;
    for (int i = HOLD_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        free_slot = HOLD_W'(i);
      end
    end
  end
  assign room = !(&valid_r);

  always_comb begin
    case (go)
      GO_PASS:  dest_ready = i_pass_ready;
      GO_LOCAL: dest_ready = i_local_ready;
      GO_FAR:   dest_ready = i_far_ready;
      GO_ERROR: dest_ready = i_rsp_ready;
      default:  dest_ready = retry_r || room;
    endcase
  end

  assign fire          = candidate_valid && dest_ready;
  assign insert        = fire && !retry_r && go == GO_HOLD;
  assign update        = fire && retry_r && go == GO_HOLD;
  assign leave         = fire && retry_r && go != GO_HOLD;
  assign o_dec_ready   = !retry_r && dest_ready;
  assign stalled_head  = !retry_r && i_dec_valid && go != GO_HOLD && !dest_ready;

  // OUTPUTS
  assign o_pass_valid  = candidate_valid && go == GO_PASS;
  assign o_pass        = candidate;
  assign o_local_valid = candidate_valid && go == GO_LOCAL;
  always_comb begin
    o_local       = '0;
    o_local.req   = candidate;
    o_local.entry = hit_entry;
  end
  assign o_far_valid = candidate_valid && go == GO_FAR;
  always_comb begin
    o_far           = '0;
    o_far.req       = candidate;
    o_far.buf_hit   = hit;
    o_far.buf_entry = hit_entry;
  end
  assign o_rsp_valid = candidate_valid && go == GO_ERROR;
  always_comb begin
    o_rsp       = '0;
    o_rsp.op    = candidate.op == REQ_ATOMIC ? bzm_pkg::RSP_READ_DATA : bzm_pkg::RSP_WRITE_ACK;
    o_rsp.id    = candidate.id;
    o_rsp.tag   = candidate.tag;
    o_rsp.error = 1'b1;
  end

  assign o_alloc_valid = fire && go_alloc;
  assign o_alloc_chunk = candidate.chunk;
  assign o_alloc_wb    = candidate.policy == bzm_pkg::POLICY_WB;
  assign o_clean_valid = fire && go_clean;
  assign o_clean_entry = dirty_entry;
  assign o_free_valid  = fire && go_free;
  assign o_free_entry  = hit_entry;

  // RETRY PICK
  // The RAM output holds until the next read, so a retry that its output did not
  // take is offered again from the same read.
  assign pick = pick_valid && !(retry_r && !fire) && !stalled_head;

  bzm_ram_1r1w #(
      .DEPTH(HOLD_ENTRIES),
      .WIDTH(REQ_BITS)
  ) u_queue (
      .i_clk  (i_clk),
      .i_re   (pick),
      .i_raddr(pick_slot),
      .o_rdata(ram_rdata),
      .i_we   (insert),
      .i_waddr(free_slot),
      .i_wdata(REQ_BITS'(i_dec)),
      .i_wmask('1)
  );

  // ENTRY STATE
  always_comb begin
    valid_nxt  = valid_r;
    woken_nxt  = woken_r;
    failed_nxt = failed_r;
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      if (valid_r[i] && kind_r[i] == WAIT_BUF && i_buf_wake[index_r[i][BUF_W-1:0]]) begin
        woken_nxt[i] = 1'b1;
      end
      if (valid_r[i] && kind_r[i] == WAIT_FAR && i_far_wake[index_r[i][FAR_SLOT_W-1:0]]) begin
        woken_nxt[i] = 1'b1;
      end
      if (valid_r[i] && kind_r[i] == WAIT_BUF && fetch_wait_r[i] && i_buf_fail[index_r[i][BUF_W-1:0]]) begin
        failed_nxt[i] = 1'b1;
      end
    end

    // The local atomics of the chunk queued behind a failed one fail with it, because
    // the buffer frees the entry and they would otherwise fetch the chunk again. Only
    // the atomic whose own fetch failed marks them. An atomic still behind a marked one
    // came after the failed one left, so it must fetch the chunk again.
    if (leave && candidate_failed && fetch_wait_r[retry_slot_r]) begin
      for (int i = 0; i < HOLD_ENTRIES; i++) begin
        if (line_eq[i] && local_r[i] && half_r[i] == candidate.chunk[0]) begin
          failed_nxt[i] = 1'b1;
        end
      end
    end

    // An entry set to wait in this cycle takes the wake-ups of this cycle, because
    // its check saw the state before them.
    if (insert || update) begin
      valid_nxt[insert?free_slot : retry_slot_r] = 1'b1;
      woken_nxt[insert ? free_slot : retry_slot_r] =
          (go_kind == WAIT_BUF && i_buf_wake[go_index[BUF_W-1:0]]) ||
          (go_kind == WAIT_FAR && i_far_wake[go_index[FAR_SLOT_W-1:0]]);
      failed_nxt[insert ? free_slot : retry_slot_r] =
          (go_fetch_wait && i_buf_fail[go_index[BUF_W-1:0]]) || (update && failed_r[retry_slot_r]);
    end
    if (leave) begin
      valid_nxt[retry_slot_r]  = 1'b0;
      woken_nxt[retry_slot_r]  = 1'b0;
      failed_nxt[retry_slot_r] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      woken_r  <= '0;
      failed_r <= '0;
      retry_r  <= 1'b0;
    end else begin
      valid_r  <= valid_nxt;
      woken_r  <= woken_nxt;
      failed_r <= failed_nxt;
      if (pick) begin
        retry_r <= 1'b1;
      end else if (fire) begin
        retry_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick) begin
      retry_slot_r <= pick_slot;
    end
    if (insert) begin
      for (int k = 0; k < HOLD_ENTRIES; k++) begin
        before_r[k][free_slot] <= 1'b0;
        older_r[k][free_slot]  <= 1'b0;
      end
      line_r[free_slot]   <= candidate_line;
      half_r[free_slot]   <= candidate.chunk[0];
      local_r[free_slot]  <= candidate.cls == CLASS_LOCAL;
      id_r[free_slot]     <= candidate.id;
      before_r[free_slot] <= line_eq;
      older_r[free_slot]  <= valid_r;
    end
    if (insert || update) begin
      kind_r[insert?free_slot : retry_slot_r]       <= go_kind;
      index_r[insert?free_slot : retry_slot_r]      <= go_index;
      fetch_wait_r[insert?free_slot : retry_slot_r] <= go_fetch_wait;
    end
  end

  // STATUS
  always_comb begin
    o_held_ids = '0;
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      if (valid_r[i]) begin
        o_held_ids[id_r[i]] = 1'b1;
      end
    end
  end

  assign o_evt_hold     = |valid_r;
  assign o_evt_buf_hit  = fire && !retry_r && go == GO_LOCAL;
  assign o_evt_buf_miss = o_alloc_valid;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_pass_valid, o_local_valid, o_far_valid, o_rsp_valid}
  ))
  else $error("bzm_amo_hold: one request sent to two outputs");
  a_insert_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) insert |-> !valid_r[free_slot])
  else $error("bzm_amo_hold: request held into a busy slot");
  a_retry_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retry_r |-> valid_r[retry_slot_r])
  else $error("bzm_amo_hold: retry of an empty slot");
  a_retry_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave |-> first[retry_slot_r])
  else $error("bzm_amo_hold: an entry left behind an older one of its line");
  a_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire && !retry_r && go != GO_HOLD && !candidate_fence |-> !(|line_eq))
  else $error("bzm_amo_hold: a request passed a held request of its line");
  a_no_plain_over_dirty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pass_valid && candidate_plain |-> !(|buf_block) && !(|far_line))
  else $error("bzm_amo_hold: a plain request passed a chunk in use");
  a_local_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_local_valid |-> i_buf_tags[o_local.entry].valid && !i_buf_tags[o_local.entry].fetching &&
      i_buf_tags[o_local.entry].chunk == o_local.req.chunk)
  else $error("bzm_amo_hold: a local atomic sent to an entry that does not hold its chunk");
  a_local_no_far :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_local_valid |-> !(|far_line))
  else $error("bzm_amo_hold: a local atomic sent while its line is held for far atomics");
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) candidate_valid |-> $onehot0(buf_chunk))
  else $error("bzm_amo_hold: two buffer entries hold one chunk");
  a_alloc_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_alloc_valid |-> !hit && i_alloc_ok)
  else $error("bzm_amo_hold: allocation for a chunk already in the buffer");
  a_fence_never_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) candidate_valid && candidate_fence |-> go == GO_PASS)
  else $error("bzm_amo_hold: a fence was held");
  a_no_error_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) candidate_valid |-> candidate.cls != CLASS_ERROR)
  else $error("bzm_amo_hold: a refused request reached I2");
  c_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &valid_r);
  c_retry_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) leave && go == GO_PASS);
  c_fetch_failed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fire && go == GO_ERROR);
`endif

endmodule
