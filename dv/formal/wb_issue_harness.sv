// Proof harness of the write buffer with the read side of the AXI master.
module wb_issue_harness
  import bzm_pkg::*;
(
  input logic                 i_clk,
  input lookup_t              i_lookup,
  input logic                 i_fwt_clear,
  input logic                 i_alloc_valid,
  input wb_alloc_t            i_alloc,
  input logic                 i_capture_valid,
  input logic [     WB_W-1:0] i_capture_idx,
  input logic                 i_aw_req_ready,
  input logic                 i_b_valid,
  input logic [     WB_W-1:0] i_b_idx,
  input logic                 i_b_error,
  input logic                 i_pin_valid,
  input logic [     WB_W-1:0] i_pin_idx,
  input logic                 i_drop_rsp_ready,
  input logic                 i_ar_valid,
  input ar_req_t              i_ar,
  input logic                 i_fwd_free,
  input logic                 i_split_free,
  input logic                 i_arready
`ifdef WB_ISSUE
  ,
  input logic                 i_reset
`endif
);

  // RESET
  // Held in the first cycle from the initial values. The read issue proof also
  // holds it whenever i_reset asks.
  logic rst_n_r = 1'b0;
`ifdef WB_ISSUE
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r   <= started_r && !i_reset;
  end
`else
  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end
`endif

  // DUT
  // Write data, buffer reads and R beats carry no order, so they are left idle.
  logic                    t2_fwt_hit;
  logic [    WB_CNT_W-1:0] free_count;
  logic [        WB_W-1:0] free_idx;
  logic                    aw_req_valid;
  logic [        WB_W-1:0] aw_req_idx;
  logic [      LINE_W-1:0] aw_line;
  logic [    SECTOR_W-1:0] aw_first;
  logic [    SECTOR_W-1:0] aw_last;
  scope_e                  aw_scope;
  logic [ SECTOR_BITS-1:0] rd_data;
  logic [SECTOR_BYTES-1:0] rd_strobe;
  logic [      LINE_W-1:0] ar_check_line;
  logic                    ar_hit;
  logic                    ar_fwt_hit;
  logic                    fresh_valid;
  logic [      LINE_W-1:0] fresh_line;
  logic [      LINE_W-1:0] park_check_line;
  logic [     SECTORS-1:0] park_check_sectors;
  logic                    park_check_split;
  logic                    park_block;
  logic                    park_fwd;
  logic [        WB_W-1:0] park_fwd_idx;
  logic [     SECTORS-1:0] park_fwd_sectors;
  logic                    park_fwd_part;
  logic                    wr_done_valid;
  write_done_t             wr_done;
  logic                    wr_fail_valid;
  logic [      LINE_W-1:0] wr_fail_line;
  logic                    evt_wr_error;
  logic                    evt_fwt_full;
  logic [   FWT_CNT_W-1:0] fwt_count;

  bzm_wb u_wb (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n_r),
    .i_lookup       (i_lookup),
    .o_t2_fwt_hit   (t2_fwt_hit),
    .i_fwt_clear    (i_fwt_clear),
    .o_free_count   (free_count),
    .o_free_idx     (free_idx),
    .i_alloc_valid  (i_alloc_valid),
    .i_alloc        (i_alloc),
    .i_wbd_wr_valid (1'b0),
    .i_wbd_wr       ('0),
    .i_capture_valid(i_capture_valid),
    .i_capture_idx  (i_capture_idx),
    .o_aw_req_valid (aw_req_valid),
    .o_aw_req_idx   (aw_req_idx),
    .o_aw_line      (aw_line),
    .o_aw_first     (aw_first),
    .o_aw_last      (aw_last),
    .o_aw_scope     (aw_scope),
    .i_aw_req_ready (i_aw_req_ready),
    .i_rd_en        (1'b0),
    .i_rd_idx       ('0),
    .i_rd_sector    ('0),
    .o_rd_data      (rd_data),
    .o_rd_strobe    (rd_strobe),
    .i_b_valid      (i_b_valid),
    .i_b_idx        (i_b_idx),
    .i_b_error      (i_b_error),
    .i_ar_line      (ar_check_line),
    .o_ar_hit       (ar_hit),
    .o_ar_fwt_hit   (ar_fwt_hit),
    .o_fresh_valid  (fresh_valid),
    .o_fresh_line   (fresh_line),
    .i_park_line    (park_check_line),
    .i_park_sectors (park_check_sectors),
    .i_park_split   (park_check_split),
    .o_park_block   (park_block),
    .o_park_fwd     (park_fwd),
    .o_park_fwd_idx (park_fwd_idx),
    .o_park_fwd_sectors(park_fwd_sectors),
    .o_park_fwd_part(park_fwd_part),
    .i_pin_valid    (i_pin_valid),
    .i_pin_idx      (i_pin_idx),
    .o_wr_done_valid(wr_done_valid),
    .o_wr_done      (wr_done),
    .o_drop_rsp_valid(),
    .o_drop_rsp     (),
    .i_drop_rsp_ready(i_drop_rsp_ready),
    .o_drop_done_valid(),
    .o_drop_done    (),
    .o_wr_fail_valid(wr_fail_valid),
    .o_wr_fail_line (wr_fail_line),
    .o_evt_wr_error (evt_wr_error),
    .o_evt_fwt_full (evt_fwt_full),
    .o_fwt_count    (fwt_count)
  );

  logic                  ar_ready;
  logic                  fwd_start;
  logic [   ENTRY_W-1:0] fwd_entry;
  logic [   SECTORS-1:0] fwd_fetch;
  logic                  fwd_split;
  logic                  fwd_fail;
  logic                  beat_valid;
  fill_beat_t            beat;
  logic                  arvalid;
  logic [  AXI_ID_W-1:0] arid;
  logic [    ADDR_W-1:0] araddr;
  logic [ AXI_LEN_W-1:0] arlen;
  logic [AXI_USER_W-1:0] aruser;
  logic                  rready;
  logic                  evt_rd_beat;

  bzm_axi_read u_read (
    .i_clk               (i_clk),
    .i_rst_n             (rst_n_r),
    .i_ar_valid          (i_ar_valid),
    .i_ar                (i_ar),
    .o_ar_ready          (ar_ready),
    .o_ar_check_line     (ar_check_line),
    .i_ar_hit            (ar_hit),
    .i_ar_fwt_hit        (ar_fwt_hit),
    .i_fresh_valid       (fresh_valid),
    .i_fresh_line        (fresh_line),
    .i_wr_fail_valid     (wr_fail_valid),
    .i_wr_fail_line      (wr_fail_line),
    .o_park_check_line   (park_check_line),
    .o_park_check_sectors(park_check_sectors),
    .o_park_check_split  (park_check_split),
    .i_park_block        (park_block),
    .i_park_fwd          (park_fwd),
    .i_park_fwd_sectors  (park_fwd_sectors),
    .i_park_fwd_part     (park_fwd_part),
    .i_fwd_free          (i_fwd_free),
    .i_split_free        (i_split_free),
    .o_fwd_start         (fwd_start),
    .o_fwd_entry         (fwd_entry),
    .o_fwd_fetch         (fwd_fetch),
    .o_fwd_split         (fwd_split),
    .o_fwd_fail          (fwd_fail),
    .i_split_open        (1'b0),
    .i_split_entry       ('0),
    .o_beat_valid        (beat_valid),
    .o_beat              (beat),
    .o_beat_split        (),
    .i_beat_pop          (1'b0),
    .o_arvalid           (arvalid),
    .i_arready           (i_arready),
    .o_arid              (arid),
    .o_araddr            (araddr),
    .o_arlen             (arlen),
    .o_aruser            (aruser),
    .i_rvalid            (1'b0),
    .o_rready            (rready),
    .i_rid               ('0),
    .i_rdata             ('0),
    .i_rresp             ('0),
    .i_rlast             (1'b0),
    .o_evt_rd_beat       (evt_rd_beat)
  );

  // WRITES AS THE PORTS SEE THEM
  // An entry is live from the cycle after its allocation through the cycle of its B.
  logic [WB_ENTRIES-1:0] held_r;  // allocated and not yet freed
  logic [WB_ENTRIES-1:0] live_r;
  logic [WB_ENTRIES-1:0] evict_r;
  logic [WB_ENTRIES-1:0] captured_r;
  logic [WB_ENTRIES-1:0] sent_r;  // AW taken, B not yet
  logic [    LINE_W-1:0] line_r[WB_ENTRIES];
  logic [   SECTORS-1:0] sectors_r[WB_ENTRIES];

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      held_r     <= '0;
      live_r     <= '0;
      evict_r    <= '0;
      captured_r <= '0;
      sent_r     <= '0;
      for (int k = 0; k < WB_ENTRIES; k++) begin
        line_r[k] <= '0;
      end
    end else begin
      if (i_capture_valid) begin
        captured_r[i_capture_idx] <= 1'b1;
      end
      if (aw_req_valid && i_aw_req_ready) begin
        sent_r[aw_req_idx] <= 1'b1;
      end
      if (i_b_valid) begin
        live_r[i_b_idx] <= 1'b0;
        sent_r[i_b_idx] <= 1'b0;
      end
      for (int k = 0; k < WB_ENTRIES; k++) begin
        if (held_r[k] && !live_r[k] && !(i_pin_valid && 32'(i_pin_idx) == k)) begin
          held_r[k] <= 1'b0;
        end
      end
      if (i_alloc_valid) begin
        held_r[free_idx]     <= 1'b1;
        live_r[free_idx]     <= 1'b1;
        evict_r[free_idx]    <= i_alloc.evict;
        captured_r[free_idx] <= 1'b0;
        line_r[free_idx]     <= i_alloc.line;
      end
    end
    if (i_alloc_valid) begin
      sectors_r[free_idx] <= i_alloc.sectors;
    end
  end

  // ENVIRONMENT
  // Rules of the T2 decision, the data unit and the forward engine, each checked by
  // the buffer's own assertions in the slice, and of an AXI slave.
  always_comb begin
    if (rst_n_r) begin
      assume (!i_alloc_valid || (free_count != '0 && i_alloc.sectors != '0));
      assume (!i_alloc_valid || i_alloc.scope != scope_e'(2'd3));
      // A drop with nothing to write has no B, so only drops with sectors are taken.
      assume (!i_alloc_valid || !(i_alloc.drop && i_alloc.evict));
      assume (!i_capture_valid || (held_r[i_capture_idx] && !captured_r[i_capture_idx]));
      assume (!i_pin_valid || (held_r[i_pin_idx] && evict_r[i_pin_idx]));
      assume (!i_b_valid || sent_r[i_b_idx]);
      assume (!i_ar_valid || i_ar.fetch != '0);
    end
  end

  // PART FORWARDS
  // A read whose forward took part of its sectors reads the others by AR. Its
  // sectors at the push and the sectors left for AR are kept by MSHR entry.
  logic               ar_loaded;
  logic [ENTRY_W-1:0] ar_entry;
  logic [ENTRIES-1:0] split_r;
  logic [SECTORS-1:0] push_fetch_r[ENTRIES];
  logic [SECTORS-1:0] rest_r[ENTRIES];
  logic               split_start;

  assign split_start = fwd_start && !fwd_fail && fwd_split;

  // The MSHR file has one read of an entry in the read side at a time, so a read
  // of an entry is not pushed again before it has left for AR or the forward engine.
  // The read issue proof assumes the same from its own record of the reads.
`ifndef WB_ISSUE
  logic [ENTRIES-1:0] inflight_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      inflight_r <= '0;
    end else begin
      if (ar_loaded) begin
        inflight_r[ar_entry] <= 1'b0;
      end
      if (fwd_start && !split_start) begin
        inflight_r[fwd_entry] <= 1'b0;
      end
      if (i_ar_valid && ar_ready) begin
        inflight_r[i_ar.entry] <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n_r) begin
      assume (!(i_ar_valid && ar_ready) || !inflight_r[i_ar.entry]);
    end
  end
`endif

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      split_r <= '0;
    end else begin
      if (split_start) begin
        split_r[fwd_entry] <= 1'b1;
      end
      if (i_ar_valid && ar_ready) begin
        split_r[i_ar.entry] <= 1'b0;
      end
    end
    if (split_start) begin
      rest_r[fwd_entry] <= push_fetch_r[fwd_entry] & ~fwd_fetch;
    end
    if (i_ar_valid && ar_ready) begin
      push_fetch_r[i_ar.entry] <= i_ar.fetch;
    end
  end

  // AR LOADS
  // A read loaded into the AR register in cycle t shows in o_arvalid at t+1, and
  // no write of its line that was live at t may remain unacknowledged then. After
  // a part forward only writes that hold a sector left for AR count. An entry live
  // at the load is not allocated again before the next cycle, so its sectors are
  // still in place.
  logic                  ar_free_r;
  logic [WB_ENTRIES-1:0] live_at_load_r;
  logic [    LINE_W-1:0] line_at_load_r[WB_ENTRIES];
  logic [    LINE_W-1:0] ar_line;
  logic                  overtaken;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      ar_free_r      <= 1'b0;
      live_at_load_r <= '0;
    end else begin
      ar_free_r      <= !arvalid || i_arready;
      live_at_load_r <= live_r;
    end
    line_at_load_r    <= line_r;
  end

  assign ar_loaded = ar_free_r && arvalid;
  assign ar_line   = araddr[ADDR_W-1:OFFSET_W];
  assign ar_entry  = ENTRY_W'(arid);

  always_comb begin
    overtaken = 1'b0;
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (ar_loaded && live_at_load_r[k] && line_at_load_r[k] == ar_line
          && (!split_r[ar_entry] || (sectors_r[k] & rest_r[ar_entry]) != '0)) begin
        overtaken = 1'b1;
      end
    end
  end

`ifdef WB_ISSUE
  // ORDER AND CONTENTS OF THE ENTRIES
  logic [WB_ENTRIES-1:0] older_r[WB_ENTRIES];  // [k][j] when j was allocated before k

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      for (int k = 0; k < WB_ENTRIES; k++) begin
        older_r[k] <= '0;
      end
    end else if (i_alloc_valid) begin
      for (int k = 0; k < WB_ENTRIES; k++) begin
        older_r[k][free_idx] <= 1'b0;
      end
      older_r[free_idx]   <= held_r & ~(WB_ENTRIES'(1) << free_idx);
    end
  end

  // FAILED-WRITE TABLE
  // Kept apart from the buffer's own table, by line only, so the row chosen does not matter.
  logic                   b_failed;
  logic [     LINE_W-1:0] b_line;
  logic [FWT_ENTRIES-1:0] table_valid_r;
  logic [     LINE_W-1:0] table_line_r[FWT_ENTRIES];
  logic [FWT_ENTRIES-1:0] table_kept;
  logic                   table_hit_push;
  logic                   table_hit_b;
  logic                   table_insert;
  int unsigned            table_row;

  assign b_failed   = i_b_valid && i_b_error;
  assign b_line     = line_r[i_b_idx];
  assign table_kept = i_fwt_clear ? '0 : table_valid_r;

  always_comb begin
    table_hit_push = 1'b0;
    table_hit_b    = 1'b0;
    table_row      = 0;
    for (int k = 0; k < FWT_ENTRIES; k++) begin
      if (table_kept[k] && table_line_r[k] == i_ar.line) begin
        table_hit_push = 1'b1;
      end
      if (table_kept[k] && table_line_r[k] == b_line) begin
        table_hit_b = 1'b1;
      end
      if (!table_kept[k]) begin
        table_row = k;
      end
    end
  end

  assign table_insert = b_failed && !table_hit_b && !(&table_kept);

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      table_valid_r <= '0;
    end else begin
      table_valid_r <= table_kept;
      if (table_insert) begin
        table_valid_r[table_row] <= 1'b1;
        table_line_r[table_row]  <= b_line;
      end
    end
  end

  // READS IN FLIGHT
  // Tracked by MSHR entry from the push until the read is loaded into AR or its forward starts.
  logic                push;
  logic                forward_d_r;
  logic [ ENTRY_W-1:0] forward_entry_d_r;
  logic                forward_fail_d_r;
  logic [ ENTRIES-1:0] leaving;
  logic [ ENTRIES-1:0] pending_r;
  logic [ ENTRIES-1:0] failed_r;  // line in the table at the push, or an error B since
  logic [  LINE_W-1:0] read_line_r[ENTRIES];
  logic [ ENTRIES-1:0] ahead_r[ENTRIES];  // [e][f] when f has e's line and was pushed first
  logic [ ENTRIES-1:0] followed_r;  // pushed behind a read of its line

  logic [ ENTRIES-1:0] same_line_push;

  assign push     = i_ar_valid && ar_ready;

  always_comb begin
    for (int f = 0; f < ENTRIES; f++) begin
      same_line_push[f] = read_line_r[f] == i_ar.line;
    end
  end

  always_comb begin
    leaving = '0;
    if (ar_loaded) begin
      leaving[ar_entry] = 1'b1;
    end
    if (forward_d_r) begin
      leaving[forward_entry_d_r] = 1'b1;
    end
  end

  always_comb begin
    if (rst_n_r) begin
      assume (!push || !pending_r[i_ar.entry]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      pending_r   <= '0;
      failed_r    <= '0;
      followed_r  <= '0;
      forward_d_r <= 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        ahead_r[e] <= '0;
      end
    end else begin
      forward_d_r       <= fwd_start && !split_start;
      forward_entry_d_r <= fwd_entry;
      forward_fail_d_r  <= fwd_fail;
      for (int e = 0; e < ENTRIES; e++) begin
        if (pending_r[e] && b_failed && b_line == read_line_r[e] && !split_r[e]
            && !(split_start && fwd_entry == ENTRY_W'(e))) begin
          failed_r[e] <= 1'b1;
        end
        if (leaving[e]) begin
          pending_r[e] <= 1'b0;
        end
        for (int f = 0; f < ENTRIES; f++) begin
          if (leaving[f]) begin
            ahead_r[e][f] <= 1'b0;
          end
        end
      end
      if (push) begin
        pending_r[i_ar.entry]    <= 1'b1;
        read_line_r[i_ar.entry]  <= i_ar.line;
        failed_r[i_ar.entry]     <= table_hit_push || (b_failed && b_line == i_ar.line);
        followed_r[i_ar.entry]   <= (pending_r & ~leaving & same_line_push) != '0;
        for (int f = 0; f < ENTRIES; f++) begin
          ahead_r[i_ar.entry][f] <= pending_r[f] && !leaving[f] && same_line_push[f];
        end
      end
    end
  end

  // PROPERTIES
  // Reads leave once, at their own line, in order of the line and never failed
  logic unknown_leave;
  logic failed_to_ar;
  logic out_of_order;
  logic error_without_cause;

  always_comb begin
    unknown_leave = (ar_loaded && (!pending_r[ar_entry] || ar_line != read_line_r[ar_entry]))
                    || (forward_d_r && !pending_r[forward_entry_d_r])
                    || (ar_loaded && forward_d_r && ar_entry == forward_entry_d_r);
    failed_to_ar  = ar_loaded && failed_r[ar_entry];
    out_of_order  = (ar_loaded && (ahead_r[ar_entry] & ~leaving) != '0)
                    || (forward_d_r && (ahead_r[forward_entry_d_r] & ~leaving) != '0);
    error_without_cause = forward_d_r && forward_fail_d_r && !failed_r[forward_entry_d_r];
  end

  // A forward names a captured eviction of the line, newest of its line, that holds a
  // fetched sector. It takes exactly the fetched sectors the eviction holds, and no
  // live entry of the line holds one of the others. A read forwards once.
  logic               bad_source;
  logic [SECTORS-1:0] source_rest;

  assign source_rest = push_fetch_r[fwd_entry] & ~sectors_r[park_fwd_idx];

  always_comb begin
    bad_source = 1'b0;
    if (fwd_start && !fwd_fail) begin
      if (!pending_r[fwd_entry] || !held_r[park_fwd_idx] || !evict_r[park_fwd_idx]
          || !captured_r[park_fwd_idx] || line_r[park_fwd_idx] != read_line_r[fwd_entry]
          || (push_fetch_r[fwd_entry] & sectors_r[park_fwd_idx]) == '0
          || fwd_fetch != (push_fetch_r[fwd_entry] & sectors_r[park_fwd_idx])
          || fwd_split != (source_rest != '0) || split_r[fwd_entry]) begin
        bad_source = 1'b1;
      end
      for (int k = 0; k < WB_ENTRIES; k++) begin
        if (live_r[k] && line_r[k] == read_line_r[fwd_entry]
            && (older_r[k][park_fwd_idx] || (sectors_r[k] & source_rest) != '0)) begin
          bad_source = 1'b1;
        end
      end
    end
  end

  // The AR after a part forward reads from the first to the last sector left
  logic bad_rest_burst;

  always_comb begin
    logic [SECTOR_W-1:0] first;
    logic [SECTOR_W-1:0] last;
    first = '0;
    last  = '0;
    for (int s = SECTORS - 1; s >= 0; s--) begin
      if (rest_r[ar_entry][s]) begin
        first = SECTOR_W'(s);
      end
    end
    for (int s = 0; s < SECTORS; s++) begin
      if (rest_r[ar_entry][s]) begin
        last = SECTOR_W'(s);
      end
    end
    bad_rest_burst = ar_loaded && split_r[ar_entry]
                     && (araddr[OFFSET_W-1:5] != first || arlen != AXI_LEN_W'(last - first));
  end

  // The named entry stays allocated until the forward engine pins it
  logic            named_valid_r;
  logic [WB_W-1:0] named_idx_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      named_valid_r <= 1'b0;
    end else begin
      named_valid_r <= fwd_start && !fwd_fail;
      named_idx_r   <= park_fwd_idx;
    end
  end

  // Every pushed read is in a slot, in the parked queue or leaving
  logic lost;

  assign lost = $countones(pending_r) != $countones(u_read.slot_valid_r)
                + int'(u_read.park_count_r) + int'(ar_loaded) + int'(forward_d_r);

  // With nothing in the way a read leaves within eight cycles
  logic [3:0] quiet_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      quiet_r <= '0;
    end else if (pending_r != '0 && live_r == '0 && !i_alloc_valid && !i_b_valid
                 && i_arready && i_fwd_free && i_split_free && leaving == '0) begin
      quiet_r <= quiet_r + 1'b1;
    end else begin
      quiet_r <= '0;
    end
  end

  // AW of a captured, live, unsent entry, with no older live entry of its line unsent
  // and no other entry of its line sent
  logic bad_aw;

  always_comb begin
    bad_aw = 1'b0;
    if (aw_req_valid && i_aw_req_ready) begin
      if (!live_r[aw_req_idx] || sent_r[aw_req_idx] || !captured_r[aw_req_idx]) begin
        bad_aw = 1'b1;
      end
      for (int k = 0; k < WB_ENTRIES; k++) begin
        if (k != 32'(aw_req_idx) && line_r[k] == line_r[aw_req_idx]
            && (sent_r[k] || (live_r[k] && older_r[aw_req_idx][k]))) begin
          bad_aw = 1'b1;
        end
      end
    end
  end

`endif

  always_comb begin
    if (rst_n_r) begin
      p_fill_after_write : assert (!overtaken);
`ifdef WB_ISSUE
      p_leave_known : assert (!unknown_leave);
      p_fail_no_ar : assert (!failed_to_ar);
      p_fail_why : assert (!error_without_cause);
      p_line_order : assert (!out_of_order);
      p_forward_source : assert (!bad_source);
      p_rest_burst : assert (!bad_rest_burst);
      p_forward_kept : assert (!named_valid_r || u_wb.valid_r[named_idx_r]);
      p_no_loss : assert (!lost);
      p_progress : assert (quiet_r < 4'd8);
      p_aw_order : assert (!bad_aw);
`endif
    end
  end

  // REACHABILITY
  logic parked_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      parked_r <= 1'b0;
    end else if (i_ar_valid && ar_ready && ar_hit) begin
      parked_r <= 1'b1;
    end
  end

`ifdef WB_ISSUE
  logic reset_seen_r;

  always_ff @(posedge i_clk) begin
    if (started_r && !rst_n_r && pending_r != '0) begin
      reset_seen_r <= 1'b1;
    end else if (!started_r) begin
      reset_seen_r <= 1'b0;
    end
  end

  // AW of an entry behind an acknowledged entry of its line that is still held
  logic aw_follows;

  always_comb begin
    aw_follows = 1'b0;
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (older_r[aw_req_idx][k] && held_r[k] && !live_r[k] && line_r[k] == line_r[aw_req_idx]) begin
        aw_follows = 1'b1;
      end
    end
  end
`endif

  always_comb begin
    if (rst_n_r) begin
      c_parked_then_sent : cover (parked_r && ar_loaded && held_r == '0);
      c_forwarded_full : cover (fwd_start && !fwd_fail && held_r == '1);
      c_forwarded_part : cover (split_start);
      c_rest_before_b : cover (ar_loaded && split_r[ar_entry] && (live_at_load_r & held_r) != '0);
`ifdef WB_ISSUE
      c_failed_read : cover (forward_d_r && forward_fail_d_r && table_valid_r == '0);
      c_line_order : cover (leaving != '0 && (followed_r & leaving) != '0);
      c_slots_full : cover (&u_read.slot_valid_r && !ar_ready);
      c_quiet_leave : cover (quiet_r == 4'd3 && leaving != '0);
      c_aw_behind_b : cover (aw_req_valid && i_aw_req_ready && aw_follows);
      c_reset_in_flight : cover (reset_seen_r && ar_loaded);
`endif
    end
  end

endmodule
