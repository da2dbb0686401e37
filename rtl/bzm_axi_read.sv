// AXI4 read side: parked reads, read issue and R beats for the fill port.
module bzm_axi_read
  import bzm_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_ar_valid,
  input  ar_req_t                     i_ar,
  output logic                        o_ar_ready,
  output logic       [    LINE_W-1:0] o_ar_check_line,
  input  logic                        i_ar_hit,
  input  logic                        i_ar_fwt_hit,
  input  logic                        i_fresh_valid,
  input  logic       [    LINE_W-1:0] i_fresh_line,
  input  logic                        i_wr_fail_valid,
  input  logic       [    LINE_W-1:0] i_wr_fail_line,
  output logic       [    LINE_W-1:0] o_park_check_line,
  output logic       [   SECTORS-1:0] o_park_check_sectors,
  output logic                        o_park_check_split,
  input  logic                        i_park_block,
  input  logic                        i_park_fwd,
  input  logic       [   SECTORS-1:0] i_park_fwd_sectors,
  input  logic                        i_park_fwd_part,
  input  logic                        i_fwd_free,
  input  logic                        i_split_free,
  output logic                        o_fwd_start,
  output logic       [   ENTRY_W-1:0] o_fwd_entry,
  output logic       [   SECTORS-1:0] o_fwd_fetch,
  output logic                        o_fwd_split,
  output logic                        o_fwd_fail,
  input  logic                        i_split_open,
  input  logic       [   ENTRY_W-1:0] i_split_entry,
  output logic                        o_beat_valid,
  output fill_beat_t                  o_beat,
  output logic                        o_beat_split,
  input  logic                        i_beat_pop,
  output logic                        o_arvalid,
  input  logic                        i_arready,
  output logic       [  AXI_ID_W-1:0] o_arid,
  output logic       [    ADDR_W-1:0] o_araddr,
  output logic       [ AXI_LEN_W-1:0] o_arlen,
  output logic       [AXI_USER_W-1:0] o_aruser,
  input  logic                        i_rvalid,
  output logic                        o_rready,
  input  logic       [  AXI_ID_W-1:0] i_rid,
  input  logic       [AXI_DATA_W-1:0] i_rdata,
  input  logic       [           1:0] i_rresp,
  input  logic                        i_rlast,
  output logic                        o_evt_rd_beat
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned PARK_ENTRIES = 4;
  localparam int unsigned PARK_W = 2;
  localparam int unsigned PARK_CNT_W = 3;
  localparam int unsigned COPIES = 4;  // copies of each AR enable and select, a quarter of the bits each

  // The AR fields that vary, in the order they are loaded.
  typedef struct packed {
    logic [ENTRY_W-1:0]  entry;
    logic [LINE_W-1:0]   line;
    logic [SECTOR_W-1:0] first;
    logic [SECTOR_W-1:0] span;
    logic [SECTORS-1:0]  skip;  // sectors of the burst whose beats are dropped
    scope_e              scope;
  } ar_word_t;

  localparam int unsigned AR_WORD_W = $bits(ar_word_t);

  function automatic logic [SECTOR_W-1:0] first_sector(input logic [SECTORS-1:0] sectors);
    logic [SECTOR_W-1:0] first;
    first = '0;
    for (int s = SECTORS - 1; s >= 0; s--) begin
      if (sectors[s]) begin
        first = SECTOR_W'(s);
      end
    end
    return first;
  endfunction

  // The burst length is formed from the spans between set sectors rather than by a
  // subtract.
  function automatic logic [SECTOR_W-1:0] burst_span(input logic [SECTORS-1:0] sectors);
    logic [SECTORS-1:0] span;
    logic [SECTOR_W-1:0] len;
    span = '0;
    for (int d = 1; d < SECTORS; d++) begin
      for (int s = 0; s + d < SECTORS; s++) begin
        span[d] = span[d] | (sectors[s] & sectors[s+d]);
      end
    end
    len = '0;
    for (int d = 1; d < SECTORS; d++) begin
      if (span[d]) begin
        len = SECTOR_W'(d);
      end
    end
    return len;
  endfunction

  function automatic ar_word_t ar_word(input ar_req_t read, input logic split);
    ar_word_t word;
    word.entry = read.entry;
    word.line  = read.line;
    word.first = first_sector(read.fetch);
    word.span  = burst_span(read.fetch);
    word.skip  = split ? ~read.fetch : '0;
    word.scope = read.scope;
    return word;
  endfunction

  // ISSUE SLOTS
  // A read from the MSHR file enters one of two slots with the line check of its
  // own cycle. The slot then compares its line with the write buffer entry allocated
  // in each later cycle, so the AR load reads registered flags and one compare.
  // Free slots load the presented read in every cycle and a push only sets the
  // valid bit, so the slot registers need no late enable.
  ar_req_t                   slot_r         [SLOTS];
  logic    [     SLOTS-1:0]  slot_valid_r;
  logic    [     SLOTS-1:0]  slot_valid_nxt;
  logic    [     SLOTS-1:0]  slot_hit_r;  // must park: its line has a write, a failure or a parked read
  logic    [     SLOTS-1:0]  slot_fail_r;  // its line failed a write
  logic                      slot_wr_r;
  logic                      slot_rd_r;
  logic    [     SLOTS-1:0]  slot_fresh;
  logic    [     SLOTS-1:0]  slot_fail_now;
  logic    [     SLOTS-1:0]  slot_parks;  // hit or fresh, so it goes to the parked reads
  logic    [     SLOTS-1:0]  slot_same_line;
  logic                      push;
  logic                      push_hit;
  logic                      push_fail;
  ar_req_t                   new_read;  // the oldest slot
  logic                      new_valid;
  logic                      new_clear;
  logic                      new_to_ar;
  logic                      new_to_park;
  logic                      new_pop;

  // PARKED READS
  // A ring of four. Free entries load the oldest slot in every cycle, for the same
  // reason as the slots.
  ar_req_t                   park_q_r       [PARK_ENTRIES];
  ar_req_t                   park_head;
  logic    [PARK_ENTRIES-1:0] park_valid_r;
  logic    [PARK_ENTRIES-1:0] park_valid_nxt;
  logic    [PARK_ENTRIES-1:0] park_fail_r;
  logic    [PARK_ENTRIES-1:0] park_fail_nxt;
  logic                       park_head_fail;
  logic    [      PARK_W-1:0] park_head_idx_r;
  logic    [      PARK_W-1:0] park_tail_r;
  logic    [  PARK_CNT_W-1:0] park_count_r;
  logic                       park_checked_r;  // the write buffer's registered check is of this head
  logic                       head_split_r;  // the head's forward has started, the rest waits for AR
  logic                       split_start;
  logic                       fwd_ok;
  logic                       park_any;
  logic                       park_room;
  logic                       park_fresh;
  logic                       park_ready;
  logic                       park_prio_r;  // the AR load takes the parked head in this cycle
  logic    [PARK_ENTRIES-1:0] park_line_hit;
  logic                       park_same_line;
  logic                       park_to_ar;
  logic                       park_to_fwd;
  logic                       park_pop;
  logic                       park_push;

  // READ ISSUE
  logic                       ar_free;
  logic                       ar_load;
  logic                       arvalid_r;
  ar_word_t                   ar_word_r;
  ar_word_t                   slot_word      [SLOTS];
  ar_word_t                   park_word;

  // Copies of the AR valid, the oldest slot pointer and the source select, one for each
  // quarter of the AR word, so that no enable or select of the word has a large fan-out.
  (* keep *) logic [COPIES-1:0] arvalid_copy_r;
  (* keep *) logic [COPIES-1:0] slot_rd_copy_r;
  (* keep *) logic [COPIES-1:0] park_prio_copy_r;

  // SLOT CHECKS
  always_comb begin
    for (int k = 0; k < PARK_ENTRIES; k++) begin
      park_line_hit[k] = park_valid_r[k] && park_q_r[k].line == i_ar.line;
    end
    for (int k = 0; k < SLOTS; k++) begin
      slot_fresh[k]     = i_fresh_valid && i_fresh_line == slot_r[k].line;
      slot_fail_now[k]  = i_wr_fail_valid && i_wr_fail_line == slot_r[k].line;
      slot_parks[k]     = slot_hit_r[k] || slot_fresh[k];
      slot_same_line[k] = slot_valid_r[k] && slot_parks[k] && slot_r[k].line == i_ar.line;
    end
  end

  // A read also parks behind an earlier read of its line that parks, so reads of one
  // line leave in order.
  assign park_same_line  = |park_line_hit || |slot_same_line;
  assign push_hit        = i_ar_hit || i_ar_fwt_hit || park_same_line;
  assign push_fail       = i_ar_fwt_hit || (i_wr_fail_valid && i_wr_fail_line == i_ar.line);
  assign o_ar_check_line = i_ar.line;
  assign o_ar_ready      = !(&slot_valid_r);
  assign push            = i_ar_valid && o_ar_ready;

  assign new_read        = slot_r[slot_rd_r];
  assign new_valid       = slot_valid_r[slot_rd_r];
  assign new_clear       = new_valid && !slot_parks[slot_rd_r];

  // PARKED HEAD
  assign park_any             = park_count_r != '0;
  assign park_room            = 32'(park_count_r) < PARK_ENTRIES;
  assign park_head            = park_q_r[park_head_idx_r];
  assign park_head_fail       = park_fail_r[park_head_idx_r];
  assign park_fresh           = i_fresh_valid && i_fresh_line == park_head.line;
  assign o_park_check_line    = park_head.line;
  assign o_park_check_sectors = park_head.fetch;
  assign o_park_check_split   = head_split_r;

  // The write buffer answers for the head of the previous cycle. A head marked
  // failed goes to the forward engine for error beats, never to AR. A forward of
  // part of the sectors leaves the head in place with the other sectors, which
  // then go to AR as any parked read. Only one such forward is open at a time.
  assign fwd_ok      = park_checked_r && i_park_fwd && !park_fresh
                       && (!i_park_fwd_part || i_split_free);
  assign park_ready  = park_any && park_checked_r && !park_head_fail && !i_park_block
                       && !i_park_fwd && !park_fresh;
  assign park_to_fwd = park_any && (park_head_fail || fwd_ok) && i_fwd_free;
  assign split_start = park_to_fwd && !park_head_fail && i_park_fwd_part;

  // ISSUE ORDER
  // The oldest slot takes AR unless the parked head has the turn. The parked head gets
  // the turn in the cycle after it was free to go, so neither side can starve, and
  // the turn is a register, so it selects the AR word without waiting for the checks.
  assign ar_free     = !arvalid_r || i_arready;
  assign new_to_ar   = new_clear && ar_free && !park_prio_r;
  assign new_to_park = new_valid && slot_parks[slot_rd_r] && park_room;
  assign new_pop     = new_to_ar || new_to_park;
  assign park_to_ar  = park_ready && ar_free && park_prio_r;
  assign park_pop    = park_to_ar || (park_to_fwd && !split_start);
  assign park_push   = new_to_park;

  assign ar_load = park_to_ar || new_to_ar;

  always_comb begin
    slot_valid_nxt = slot_valid_r;
    if (new_pop) begin
      slot_valid_nxt[slot_rd_r] = 1'b0;
    end
    if (push) begin
      slot_valid_nxt[slot_wr_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r     <= '0;
      slot_wr_r        <= 1'b0;
      slot_rd_r        <= 1'b0;
      slot_rd_copy_r   <= '0;
    end else begin
      slot_valid_r     <= slot_valid_nxt;
      slot_wr_r        <= slot_wr_r ^ push;
      slot_rd_r        <= slot_rd_r ^ new_pop;
      slot_rd_copy_r   <= slot_rd_copy_r ^ {COPIES{new_pop}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SLOTS; k++) begin
      if (!slot_valid_r[k]) begin
        slot_r[k]      <= i_ar;
        slot_hit_r[k]  <= push_hit;
        slot_fail_r[k] <= push_fail;
      end else begin
        slot_hit_r[k]  <= slot_parks[k];
        slot_fail_r[k] <= slot_fail_r[k] || slot_fail_now[k];
      end
    end
  end

  always_comb begin
    park_valid_nxt = park_valid_r;
    if (park_pop) begin
      park_valid_nxt[park_head_idx_r] = 1'b0;
    end
    if (park_push) begin
      park_valid_nxt[park_tail_r] = 1'b1;
    end
  end

  // FAILED WRITES
  // The failing write is still live in the cycle of its B, so no read of its line
  // leaves for AR then. Reads parked or waiting in a slot by that cycle are marked
  // here, and later ones find the line in the failed-write table. A head whose
  // forward has started is not marked, because it waits for no write any more.
  always_comb begin
    for (int k = 0; k < PARK_ENTRIES; k++) begin
      park_fail_nxt[k] = park_fail_r[k] || (i_wr_fail_valid && park_q_r[k].line == i_wr_fail_line
                                            && !((head_split_r || split_start)
                                                 && park_head_idx_r == PARK_W'(k)));
    end
    if (park_push) begin
      park_fail_nxt[park_tail_r] = slot_fail_r[slot_rd_r] || slot_fail_now[slot_rd_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r     <= '0;
      park_fail_r      <= '0;
      park_head_idx_r  <= '0;
      park_tail_r      <= '0;
      park_count_r     <= '0;
      park_checked_r   <= 1'b0;
      head_split_r     <= 1'b0;
      park_prio_r      <= 1'b0;
      park_prio_copy_r <= '0;
    end else begin
      park_valid_r     <= park_valid_nxt;
      park_fail_r      <= park_fail_nxt;
      park_head_idx_r  <= park_head_idx_r + PARK_W'(park_pop);
      park_tail_r      <= park_tail_r + PARK_W'(park_push);
      park_count_r     <= park_count_r + PARK_CNT_W'(park_push) - PARK_CNT_W'(park_pop);
      park_checked_r   <= !park_pop && !(park_push && !park_any) && !split_start;
      head_split_r     <= !park_pop && (head_split_r || split_start);
      park_prio_r      <= park_ready && !park_to_ar;
      park_prio_copy_r <= {COPIES{park_ready && !park_to_ar}};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PARK_ENTRIES; k++) begin
      if (!park_valid_r[k]) begin
        park_q_r[k] <= new_read;
      end
    end
    if (split_start) begin
      park_q_r[park_head_idx_r].fetch <= park_head.fetch & ~i_park_fwd_sectors;
    end
  end

  assign o_fwd_start = park_to_fwd;
  assign o_fwd_entry = park_head.entry;
  assign o_fwd_fetch = park_head_fail ? park_head.fetch : i_park_fwd_sectors;
  assign o_fwd_split = !park_head_fail && i_park_fwd_part;
  assign o_fwd_fail  = park_head_fail;

  // READ ADDRESS
  // The AR word loads in every cycle the AR register is free, and only the valid
  // bit waits for the issue decision.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r      <= 1'b0;
      arvalid_copy_r <= '0;
    end else if (ar_load) begin
      arvalid_r      <= 1'b1;
      arvalid_copy_r <= '1;
    end else if (i_arready) begin
      arvalid_r      <= 1'b0;
      arvalid_copy_r <= '0;
    end
  end

  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      slot_word[k] = ar_word(slot_r[k], 1'b0);
    end
    park_word = ar_word(park_head, head_split_r);
  end

  for (genvar g = 0; g < COPIES; g++) begin : g_ar_word
    localparam int unsigned LOW = g * AR_WORD_W / COPIES;
    localparam int unsigned HIGH = (g + 1) * AR_WORD_W / COPIES;

    logic [HIGH-LOW-1:0] part_r;

    always_ff @(posedge i_clk) begin
      if (!arvalid_copy_r[g] || i_arready) begin
        if (park_prio_copy_r[g]) begin
          part_r <= park_word[HIGH-1:LOW];
        end else if (slot_rd_copy_r[g]) begin
          part_r <= slot_word[1][HIGH-1:LOW];
        end else begin
          part_r <= slot_word[0][HIGH-1:LOW];
        end
      end
    end

    assign ar_word_r[HIGH-1:LOW] = part_r;
  end

  assign o_arvalid = arvalid_r;
  assign o_arid    = AXI_ID_W'(ar_word_r.entry);
  assign o_araddr  = {ar_word_r.line, ar_word_r.first, 5'd0};
  assign o_arlen   = AXI_LEN_W'(ar_word_r.span);
  assign o_aruser  = AXI_USER_W'(ar_word_r.scope);

  // READ DATA
  logic       [SECTOR_W-1:0] start_r          [ENTRIES];
  logic       [SECTOR_W-1:0] beat_r           [ENTRIES];
  logic       [ SECTORS-1:0] keep_r           [ENTRIES];  // [e][b]: beat b of the burst is passed on
  logic                      rready_r;
  logic                      r_accept;
  logic                      r_take;
  fill_beat_t                r_in;
  logic                      r_in_split;  // a beat of the entry whose forward took part of its sectors
  fill_beat_t                r_main_r;
  fill_beat_t                r_skid_r;
  logic                      r_main_split_r;
  logic                      r_skid_split_r;
  logic                      r_main_valid_r;
  logic                      r_skid_valid_r;
  logic                      r_skid_valid_nxt;
  logic                      r_pop;

  assign r_accept = i_rvalid && rready_r;
  assign r_take   = r_accept && (keep_r[i_rid][0] || i_rresp[1]);
  assign r_pop    = i_beat_pop;

  assign r_in.entry = ENTRY_W'(i_rid);
  assign r_in.sector = start_r[i_rid] + beat_r[i_rid];
  assign r_in.last = i_rlast;
  assign r_in.error = i_rresp[1];
  assign r_in.data = i_rdata;
  assign r_in_split = i_split_open && ENTRY_W'(i_rid) == i_split_entry;

  // Beats of sectors taken from an eviction are accepted and dropped here, unless
  // they carry an error, which fails the fill as any R error does.
  always_ff @(posedge i_clk) begin
    if (o_arvalid && i_arready) begin
      start_r[o_arid] <= ar_word_r.first;
      keep_r[o_arid]  <= ~(ar_word_r.skip >> ar_word_r.first);
    end
    if (r_accept) begin
      keep_r[i_rid] <= {1'b1, keep_r[i_rid][SECTORS-1:1]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        beat_r[e] <= '0;
      end
    end else if (r_accept) begin
      beat_r[i_rid] <= i_rlast ? '0 : beat_r[i_rid] + 1'b1;
    end
  end

  // Two-register skid buffer, so RREADY leaves a flop.
  always_comb begin
    r_skid_valid_nxt = r_skid_valid_r;
    if (r_pop) begin
      r_skid_valid_nxt = 1'b0;
    end else if (r_take && r_main_valid_r) begin
      r_skid_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_main_valid_r <= 1'b0;
      r_skid_valid_r <= 1'b0;
      rready_r       <= 1'b0;
    end else begin
      r_skid_valid_r <= r_skid_valid_nxt;
      rready_r       <= !r_skid_valid_nxt;
      if (r_pop) begin
        r_main_valid_r <= r_skid_valid_r || r_take;
      end else if (r_take) begin
        r_main_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_pop) begin
      r_main_r       <= r_skid_valid_r ? r_skid_r : r_in;
      r_main_split_r <= r_skid_valid_r ? r_skid_split_r : r_in_split;
    end else if (r_take && !r_main_valid_r) begin
      r_main_r       <= r_in;
      r_main_split_r <= r_in_split;
    end
    if (r_take && r_main_valid_r && !r_pop) begin
      r_skid_r       <= r_in;
      r_skid_split_r <= r_in_split;
    end
  end

  assign o_beat_valid  = r_main_valid_r;
  assign o_beat        = r_main_r;
  assign o_beat_split  = r_main_split_r;
  assign o_rready      = rready_r;
  assign o_evt_rd_beat = r_accept;

  // ASSERTIONS
`ifndef SYNTHESIS
  ar_req_t ar_next;  // the read loaded into AR
  logic    ar_next_split;
  logic    park_leave;

  assign ar_next       = park_to_ar ? park_head : new_read;
  assign ar_next_split = park_to_ar && head_split_r;
  assign park_leave    = park_to_fwd && !split_start;

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
      {o_arid, o_araddr, o_arlen, o_aruser}
  ))
  else $error("bzm_axi_read: AR changed before ARREADY");
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && !o_rready |=> i_rvalid && $stable(
      {i_rid, i_rdata, i_rresp, i_rlast}
  ))
  else $error("bzm_axi_read: R changed before RREADY");
  a_beat_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_beat_valid && !i_beat_pop |=> o_beat_valid && $stable(
      o_beat
  ))
  else $error("bzm_axi_read: R beat changed before it was taken");
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_push |-> !park_valid_r[park_tail_r])
  else $error("bzm_axi_read: parked read queue overflow");
  a_fetch_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ar_valid && o_ar_ready |-> i_ar.fetch != '0)
  else $error("bzm_axi_read: read of entry %0d fetches no sector", i_ar.entry);
  a_check_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_any && park_checked_r |-> !(i_park_block && i_park_fwd))
  else $error("bzm_axi_read: read both blocked and forwarded");
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !slot_valid_r[slot_wr_r])
  else $error("bzm_axi_read: read pushed into a busy issue slot");
  a_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    slot_valid_r != '0 |-> slot_valid_r[slot_rd_r]
    && (slot_wr_r != slot_rd_r || slot_valid_r == '1))
  else $error("bzm_axi_read: issue slots out of order");
  a_issue_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    new_to_ar |-> !slot_hit_r[slot_rd_r] && !slot_fresh[slot_rd_r])
  else $error("bzm_axi_read: read of entry %0d issued with a write of its line", new_read.entry);
  a_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    arvalid_copy_r == {COPIES{arvalid_r}} && slot_rd_copy_r == {COPIES{slot_rd_r}}
    && park_prio_copy_r == {COPIES{park_prio_r}})
  else $error("bzm_axi_read: register copies differ");
  a_ar_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ar_load |=> ar_word_r == $past(ar_word(ar_next, ar_next_split)))
  else $error("bzm_axi_read: AR word differs from the read issued");
  a_split_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_split_r |-> park_any && !park_head_fail && park_head.fetch != '0 && !park_to_fwd)
  else $error("bzm_axi_read: parked head after a part forward is failed, empty or forwarded again");
  a_split_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    split_start |-> (park_head.fetch & i_park_fwd_sectors) != '0
    && (park_head.fetch & ~i_park_fwd_sectors) != '0 && (i_park_fwd_sectors & ~park_head.fetch) == '0)
  else $error("bzm_axi_read: part forward of entry %0d with no sector taken or none left",
              park_head.entry);
  // A split head is never marked by a failed write. That is safe only because the
  // pipeline holds every write to a fetched sector until the entry has filled, so no
  // live write can hold a sector left to it, and its block in split mode stays a guard.
  a_split_not_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    head_split_r && park_checked_r |-> !i_park_block)
  else $error("bzm_axi_read: split head of entry %0d blocked by a live write of a sector left",
              park_head.entry);

  // Burst tracking for the checks
  logic [  ENTRIES-1:0] rd_busy_r;
  logic [AXI_LEN_W-1:0] rd_len_r  [ENTRIES];
  logic [AXI_LEN_W-1:0] rd_count_r[ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r <= '0;
    end else begin
      if (o_arvalid && i_arready) begin
        rd_busy_r[o_arid]  <= 1'b1;
        rd_len_r[o_arid]   <= o_arlen;
        rd_count_r[o_arid] <= '0;
      end
      if (r_accept) begin
        rd_count_r[i_rid] <= rd_count_r[i_rid] + 1'b1;
        if (i_rlast) begin
          rd_busy_r[i_rid] <= 1'b0;
        end
      end
    end
  end

  a_one_read_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && i_arready |-> !rd_busy_r[o_arid])
  else $error("bzm_axi_read: second read burst on ARID %0d", o_arid);
  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_accept |-> rd_busy_r[i_rid])
  else $error("bzm_axi_read: R beat for ARID %0d with no burst", i_rid);
  a_r_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_accept |-> i_rlast == (rd_count_r[i_rid] == rd_len_r[i_rid]))
  else $error("bzm_axi_read: RLAST out of place on ARID %0d", i_rid);

  // Reads by MSHR entry, from the push until AR or the forward engine takes them
  logic [ENTRIES-1:0] issue_pending_r;
  logic [ENTRIES-1:0] issue_failed_r;  // line in the table at the push, or an error B since
  logic [ENTRIES-1:0] issue_split_r;  // part forwarded, no longer waits for a write
  logic [ LINE_W-1:0] issue_line_r  [ENTRIES];
  logic [ENTRIES-1:0] issue_ahead_r [ENTRIES];  // earlier reads of the same line
  logic [ENTRIES-1:0] issue_leaving;

  always_comb begin
    issue_leaving = '0;
    if (ar_load) begin
      issue_leaving[ar_next.entry] = 1'b1;
    end
    if (park_leave) begin
      issue_leaving[park_head.entry] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_pending_r <= '0;
      issue_failed_r  <= '0;
      issue_split_r   <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        issue_ahead_r[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (i_wr_fail_valid && i_wr_fail_line == issue_line_r[e] && !issue_split_r[e]
            && !(split_start && park_head.entry == ENTRY_W'(e))) begin
          issue_failed_r[e] <= 1'b1;
        end
        if (issue_leaving[e]) begin
          issue_pending_r[e] <= 1'b0;
        end
        issue_ahead_r[e] <= issue_ahead_r[e] & ~issue_leaving;
      end
      if (split_start) begin
        issue_split_r[park_head.entry] <= 1'b1;
      end
      if (push) begin
        issue_split_r[i_ar.entry]   <= 1'b0;
        issue_pending_r[i_ar.entry] <= 1'b1;
        issue_line_r[i_ar.entry]    <= i_ar.line;
        issue_failed_r[i_ar.entry]  <= i_ar_fwt_hit
                                       || (i_wr_fail_valid && i_wr_fail_line == i_ar.line);
        for (int f = 0; f < ENTRIES; f++) begin
          issue_ahead_r[i_ar.entry][f] <= issue_pending_r[f] && !issue_leaving[f]
                                          && issue_line_r[f] == i_ar.line;
        end
      end
    end
  end

  a_push_entry_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !issue_pending_r[i_ar.entry])
  else $error("bzm_axi_read: read of entry %0d pushed while its last read waits", i_ar.entry);
  // The checks of both ways out are single expressions rather than properties joined by
  // and, because the Verilator build fires the operands of such an and on the random
  // start state at the first edge in reset, despite disable iff.
  a_leave_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!ar_load || issue_pending_r[ar_next.entry] && ar_next.line == issue_line_r[ar_next.entry])
    && (!park_to_fwd || issue_pending_r[park_head.entry])
    && !(ar_load && park_to_fwd && ar_next.entry == park_head.entry))
  else $error("bzm_axi_read: read leaves that was not pushed, or leaves twice");
  a_fail_no_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_load |-> !issue_failed_r[ar_next.entry])
  else $error("bzm_axi_read: read of entry %0d issued after a failed write of its line",
              ar_next.entry);
  a_fail_why :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_to_fwd && park_head_fail |-> issue_failed_r[park_head.entry])
  else $error("bzm_axi_read: read of entry %0d failed with no failed write of its line",
              park_head.entry);
  a_line_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!ar_load || (issue_ahead_r[ar_next.entry] & ~issue_leaving) == '0)
    && (!park_to_fwd || (issue_ahead_r[park_head.entry] & ~issue_leaving) == '0))
  else $error("bzm_axi_read: read leaves ahead of an earlier read of its line");
  a_no_loss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(issue_pending_r) == $countones(slot_valid_r) + int'(park_count_r))
  else $error("bzm_axi_read: %0d reads pushed and waiting, %0d in the slots and the parked queue",
              $countones(issue_pending_r), $countones(slot_valid_r) + int'(park_count_r));

  // COVER POINTS
  c_read_waits_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) push && i_ar_hit);
  c_read_from_eviction :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) park_to_fwd && !park_head_fail);
  c_read_part_from_eviction :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) split_start);
  c_rest_of_part_read :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) park_to_ar && head_split_r);
  c_r_beat_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_accept && !r_take);
  c_parked_read_fails :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) park_to_fwd && park_head_fail);
  c_rresp_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_accept && i_rresp == 2'b10);
  c_rresp_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_accept && i_rresp == 2'b11);
`endif

endmodule
