// Eviction and write-through buffer with the failed-write table.
module bzm_wb
  import bzm_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  lookup_t                           i_lookup,
  output logic                              o_t2_fwt_hit,
  input  logic                              i_fwt_clear,
  output logic           [    WB_CNT_W-1:0] o_free_count,
  output logic           [        WB_W-1:0] o_free_idx,
  input  logic                              i_alloc_valid,
  input  wb_alloc_t                         i_alloc,
  input  logic                              i_wbd_wr_valid,
  input  wb_data_write_t                    i_wbd_wr,
  input  logic                              i_capture_valid,
  input  logic           [        WB_W-1:0] i_capture_idx,
  output logic                              o_aw_req_valid,
  output logic           [        WB_W-1:0] o_aw_req_idx,
  output logic           [      LINE_W-1:0] o_aw_line,
  output logic           [    SECTOR_W-1:0] o_aw_first,
  output logic           [    SECTOR_W-1:0] o_aw_last,
  output scope_e                            o_aw_scope,
  input  logic                              i_aw_req_ready,
  input  logic                              i_rd_en,
  input  logic           [        WB_W-1:0] i_rd_idx,
  input  logic           [    SECTOR_W-1:0] i_rd_sector,
  output logic           [ SECTOR_BITS-1:0] o_rd_data,
  output logic           [SECTOR_BYTES-1:0] o_rd_strobe,
  input  logic                              i_b_valid,
  input  logic           [        WB_W-1:0] i_b_idx,
  input  logic                              i_b_error,
  input  logic           [      LINE_W-1:0] i_ar_line,
  output logic                              o_ar_hit,
  output logic                              o_ar_fwt_hit,
  output logic                              o_fresh_valid,
  output logic           [      LINE_W-1:0] o_fresh_line,
  input  logic           [      LINE_W-1:0] i_park_line,
  input  logic           [     SECTORS-1:0] i_park_sectors,
  input  logic                              i_park_split,
  output logic                              o_park_block,
  output logic                              o_park_fwd,
  output logic           [        WB_W-1:0] o_park_fwd_idx,
  output logic           [     SECTORS-1:0] o_park_fwd_sectors,
  output logic                              o_park_fwd_part,
  input  logic                              i_pin_valid,
  input  logic           [        WB_W-1:0] i_pin_idx,
  output logic                              o_wr_done_valid,
  output write_done_t                       o_wr_done,
  output logic                              o_drop_rsp_valid,
  output rsp_head_t                         o_drop_rsp,
  input  logic                              i_drop_rsp_ready,
  output logic                              o_drop_done_valid,
  output write_done_t                       o_drop_done,
  output logic                              o_wr_fail_valid,
  output logic           [      LINE_W-1:0] o_wr_fail_line,
  output logic                              o_evt_wr_error,
  output logic                              o_evt_fwt_full,
  output logic           [   FWT_CNT_W-1:0] o_fwt_count
);

  localparam int unsigned RAM_DEPTH = WB_ENTRIES * SECTORS;
  localparam int unsigned RAM_ADDR_W = WB_W + SECTOR_W;
  localparam int unsigned RAM_W = SECTOR_BITS + SECTOR_BYTES;
  localparam int unsigned FWT_W = $clog2(FWT_ENTRIES);

  // ENTRY STATE
  logic [WB_ENTRIES-1:0] valid_r;
  logic [WB_ENTRIES-1:0] valid_nxt;
  logic [WB_ENTRIES-1:0] captured_r;
  logic [WB_ENTRIES-1:0] captured_nxt;
  logic [WB_ENTRIES-1:0] aw_sent_r;
  logic [WB_ENTRIES-1:0] aw_sent_nxt;
  logic [WB_ENTRIES-1:0] b_done_r;  // B received, storage kept while pinned
  logic [WB_ENTRIES-1:0] b_done_nxt;
  logic [WB_ENTRIES-1:0] older_r[WB_ENTRIES];  // [i][j]: j was allocated before i
  logic [WB_ENTRIES-1:0] older_nxt[WB_ENTRIES];
  logic [WB_ENTRIES-1:0] ahead_r[WB_ENTRIES];  // [i][j]: j is an older entry of the same line
  logic [WB_ENTRIES-1:0] ahead_nxt[WB_ENTRIES];
  logic [WB_ENTRIES-1:0] fresh_r;  // allocated in the previous cycle
  logic fresh_valid_r;
  logic [LINE_W-1:0] fresh_line_r;
  logic [WB_ENTRIES-1:0] evict_r;
  logic [WB_ENTRIES-1:0] drop_r;
  logic [WB_ENTRIES-1:0] error_r;  // BRESP error, kept for a drop's answer
  logic [TXN_TAG_W-1:0] tag_r[WB_ENTRIES];
  colour_t colour_r[WB_ENTRIES];
  logic [LINE_W-1:0] line_r[WB_ENTRIES];
  scope_e scope_r[WB_ENTRIES];
  logic [REQ_ID_W-1:0] id_r[WB_ENTRIES];
  logic [SECTORS-1:0] sectors_r[WB_ENTRIES];

  logic [WB_ENTRIES-1:0] live;  // allocated and still waiting for its B
  logic [WB_ENTRIES-1:0] live_write;  // live and holding sectors to write
  logic [WB_ENTRIES-1:0] fresh_line_hit;
  logic park_fwd_r;
  logic [WB_W-1:0] park_fwd_idx_r;
  logic [WB_ENTRIES-1:0] freeing;
  logic [WB_W-1:0] alloc_idx;
  logic [WB_ENTRIES-1:0] empty;  // a drop with nothing to write
  logic [WB_ENTRIES-1:0] empty_done;
  logic [WB_ENTRIES-1:0] answer_ready;
  logic [WB_ENTRIES-1:0] answer_take;
  logic [WB_W-1:0] answer_idx;

  // FREE ENTRIES
  always_comb begin
    alloc_idx = '0;
    for (int i = WB_ENTRIES - 1; i >= 0; i--) begin
      if (!valid_r[i]) begin
        alloc_idx = WB_W'(i);
      end
    end
  end

  assign o_free_idx   = alloc_idx;
  assign o_free_count = WB_CNT_W'($countones(~valid_r));
  assign live         = valid_r & ~b_done_r;
  assign live_write   = live & ~empty;

  // An entry is freed the cycle after its B, so that a forward that starts in
  // the cycle of the B has pinned it by then. The entry that the registered
  // check of the parked head names for a forward is kept as well, because that
  // forward starts a cycle after the check. A drop stays until its answer is
  // taken, which bounds the answers waiting for the response port.
  always_comb begin
    for (int j = 0; j < WB_ENTRIES; j++) begin
      freeing[j] = valid_r[j] && b_done_r[j] && !(i_pin_valid && i_pin_idx == WB_W'(j))
                   && !(park_fwd_r && park_fwd_idx_r == WB_W'(j))
                   && (!drop_r[j] || answer_take[j]);
    end
  end

  // DROP COMPLETION
  // A drop without sectors completes where it could send its AW, once every older
  // write of its line has had its B.
  always_comb begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      empty[i]      = drop_r[i] && sectors_r[i] == '0;
      empty_done[i] = live[i] && empty[i] && !fresh_r[i] && !(|(ahead_r[i] & live));
      answer_ready[i] = valid_r[i] && drop_r[i] && b_done_r[i];
    end
    answer_idx = '0;
    for (int i = WB_ENTRIES - 1; i >= 0; i--) begin
      if (answer_ready[i]) begin
        answer_idx = WB_W'(i);
      end
    end
    answer_take = i_drop_rsp_ready && answer_ready != '0 ? WB_ENTRIES'(1) << answer_idx : '0;
  end

  assign o_drop_rsp_valid   = |answer_ready;
  assign o_drop_rsp.op      = RSP_WRITE_ACK;
  assign o_drop_rsp.id      = id_r[answer_idx];
  assign o_drop_rsp.tag     = tag_r[answer_idx];
  assign o_drop_rsp.error   = error_r[answer_idx];
  assign o_drop_done_valid  = |answer_take;
  assign o_drop_done.id     = id_r[answer_idx];
  assign o_drop_done.colour = colour_r[answer_idx];
  assign o_drop_done.error  = error_r[answer_idx];

  // AGE ORDER
  // The allocation comes late from T2, so it is kept out of the order matrices.
  // Free rows take the valid entries in every cycle, and a new entry's same-line
  // row is formed from registers in the cycle after its allocation, when every
  // live entry but itself is older. Columns of free entries are cleared. Until
  // the row is in place the entry sends no AW and no read of its line is
  // forwarded, which keeps the formed row off those paths.
  always_comb begin
    for (int j = 0; j < WB_ENTRIES; j++) begin
      fresh_line_hit[j] = live[j] && !fresh_r[j] && line_r[j] == fresh_line_r;
    end
    for (int i = 0; i < WB_ENTRIES; i++) begin
      ahead_nxt[i] = (fresh_r[i] ? fresh_line_hit : ahead_r[i]) & valid_r;
      older_nxt[i] = valid_r[i] ? older_r[i] & valid_r : valid_r;
    end
  end

  // ENTRY UPDATE
  always_comb begin
    valid_nxt    = valid_r & ~freeing;
    captured_nxt = captured_r;
    aw_sent_nxt  = aw_sent_r;
    b_done_nxt   = b_done_r;

    if (i_capture_valid) begin
      captured_nxt[i_capture_idx] = 1'b1;
    end

    if (o_aw_req_valid && i_aw_req_ready) begin
      aw_sent_nxt[o_aw_req_idx] = 1'b1;
    end

    if (i_b_valid) begin
      b_done_nxt[i_b_idx] = 1'b1;
    end
    b_done_nxt = b_done_nxt | empty_done;

    if (i_alloc_valid) begin
      valid_nxt[alloc_idx]    = 1'b1;
      captured_nxt[alloc_idx] = i_alloc.sectors == '0;
      aw_sent_nxt[alloc_idx]  = 1'b0;
      b_done_nxt[alloc_idx]   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      captured_r <= '0;
      aw_sent_r  <= '0;
      b_done_r   <= '0;
      fresh_r    <= '0;
      fresh_valid_r <= 1'b0;
      for (int i = 0; i < WB_ENTRIES; i++) begin
        older_r[i] <= '0;
        ahead_r[i] <= '0;
      end
    end else begin
      valid_r    <= valid_nxt;
      captured_r <= captured_nxt;
      aw_sent_r  <= aw_sent_nxt;
      b_done_r   <= b_done_nxt;
      fresh_r    <= i_alloc_valid ? WB_ENTRIES'(1) << alloc_idx : '0;
      fresh_valid_r <= i_alloc_valid;
      older_r    <= older_nxt;
      ahead_r    <= ahead_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r  <= '0;
      error_r <= '0;
    end else begin
      // The error bit is cleared when its entry is freed, so a new entry finds it
      // clear and the late allocation valid stays off it.
      for (int i = 0; i < WB_ENTRIES; i++) begin
        if (freeing[i]) begin
          error_r[i] <= 1'b0;
        end
      end
      if (i_b_valid) begin
        error_r[i_b_idx] <= i_b_error;
      end
      if (i_alloc_valid) begin
        drop_r[alloc_idx] <= i_alloc.drop;
      end
    end
  end

  // Payload fields are only read while the entry is valid.
  always_ff @(posedge i_clk) begin
    fresh_line_r <= i_alloc.line;
    if (i_alloc_valid) begin
      evict_r[alloc_idx]   <= i_alloc.evict;
      colour_r[alloc_idx]  <= i_alloc.colour;
      line_r[alloc_idx]    <= i_alloc.line;
      scope_r[alloc_idx]   <= i_alloc.scope;
      id_r[alloc_idx]      <= i_alloc.id;
      tag_r[alloc_idx]     <= i_alloc.tag;
      sectors_r[alloc_idx] <= i_alloc.sectors;
    end
  end

  // WRITE ADDRESS ISSUE
  logic [WB_ENTRIES-1:0] aw_ready;
  logic [WB_ENTRIES-1:0] aw_pick;
  logic [SECTOR_W-1:0]   first_of[WB_ENTRIES];
  logic [SECTOR_W-1:0]   last_of[WB_ENTRIES];

  always_comb begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      aw_ready[i] = live[i] && captured_r[i] && !aw_sent_r[i] && !fresh_r[i] && !empty[i]
                    && !(|(ahead_r[i] & live));
    end
    for (int i = 0; i < WB_ENTRIES; i++) begin
      aw_pick[i] = aw_ready[i] && !(|(aw_ready & older_r[i]));
    end
  end

  always_comb begin
    o_aw_req_idx = '0;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (aw_pick[i]) begin
        o_aw_req_idx = WB_W'(i);
      end
    end
  end

  assign o_aw_req_valid = |aw_ready;
  assign o_aw_line      = line_r[o_aw_req_idx];
  assign o_aw_scope     = scope_r[o_aw_req_idx];

  // Every entry's first and last sector are formed ahead of the pick, which selects
  // them in its one-hot form.
  always_comb begin
    for (int i = 0; i < WB_ENTRIES; i++) begin
      first_of[i] = '0;
      last_of[i]  = '0;
      for (int s = SECTORS - 1; s >= 0; s--) begin
        if (sectors_r[i][s]) begin
          first_of[i] = SECTOR_W'(s);
        end
      end
      for (int s = 0; s < SECTORS; s++) begin
        if (sectors_r[i][s]) begin
          last_of[i] = SECTOR_W'(s);
        end
      end
    end
    o_aw_first = '0;
    o_aw_last  = '0;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (aw_pick[i]) begin
        o_aw_first = o_aw_first | first_of[i];
        o_aw_last  = o_aw_last | last_of[i];
      end
    end
  end

  // READ CHECKS
  // A new read is checked for its line alone, and the read side stores the result.
  // The entry allocated in the previous cycle is given apart, so the read side
  // compares it with the reads it holds. A drop with nothing to write only waits
  // for the writes ahead of it and sends nothing, so reads never wait for it.
  logic [WB_ENTRIES-1:0] ar_line_hit;

  always_comb begin
    for (int j = 0; j < WB_ENTRIES; j++) begin
      ar_line_hit[j] = live_write[j] && line_r[j] == i_ar_line;
    end
  end

  assign o_ar_hit      = |ar_line_hit;
  assign o_fresh_valid = fresh_valid_r && !(|(fresh_r & empty));
  assign o_fresh_line  = fresh_line_r;

  // The parked head is checked with its sectors, and the result is registered.
  // The newest live entry of the line with sectors to write decides. A captured
  // eviction that holds a sector asked for serves those sectors, and the others may
  // be read from memory at once when no live entry of the line holds one of them.
  // The eviction's AW strobes only its own sectors, so that read never meets its
  // bytes. A head whose forward has started (i_park_split) asks only for the other
  // sectors and waits while a live entry holds one of them. Anything else blocks
  // the head.
  logic [WB_ENTRIES-1:0] park_hit;
  logic [WB_ENTRIES-1:0] park_fwd;
  logic [WB_ENTRIES-1:0] younger[WB_ENTRIES];  // [j][i]: i is a younger entry of the same line
  logic                  park_fresh;
  logic [   SECTORS-1:0] park_line_sectors;  // sectors held by live entries of the line
  logic [   SECTORS-1:0] park_fwd_held;  // sectors held by the entry named
  logic                  park_block_r;
  logic [      WB_W-1:0] park_fwd_idx;
  logic [   SECTORS-1:0] park_fwd_sectors_r;
  logic                  park_fwd_part_r;

  always_comb begin
    for (int j = 0; j < WB_ENTRIES; j++) begin
      for (int i = 0; i < WB_ENTRIES; i++) begin
        younger[j][i] = ahead_r[i][j];
      end
    end
  end

  always_comb begin
    park_fwd_idx      = '0;
    park_fwd_held     = '0;
    park_line_sectors = '0;
    for (int j = 0; j < WB_ENTRIES; j++) begin
      park_hit[j] = live_write[j] && line_r[j] == i_park_line;
      if (park_hit[j]) begin
        park_line_sectors = park_line_sectors | sectors_r[j];
      end
    end
    park_fresh = |(park_hit & fresh_r);
    for (int j = 0; j < WB_ENTRIES; j++) begin
      park_fwd[j] = park_hit[j] && !(|(park_hit & younger[j])) && evict_r[j] && captured_r[j]
                    && (i_park_sectors & sectors_r[j]) != '0
                    && (i_park_sectors & ~sectors_r[j] & park_line_sectors) == '0
                    && !park_fresh && !i_park_split;
      if (park_fwd[j]) begin
        park_fwd_idx  = WB_W'(j);
        park_fwd_held = park_fwd_held | sectors_r[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_block_r   <= 1'b0;
      park_fwd_r     <= 1'b0;
      park_fwd_idx_r <= '0;
    end else begin
      park_block_r   <= i_park_split ? (i_park_sectors & park_line_sectors) != '0
                                     : |park_hit && !(|park_fwd);
      park_fwd_r     <= |park_fwd;
      park_fwd_idx_r <= park_fwd_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    park_fwd_sectors_r <= i_park_sectors & park_fwd_held;
    park_fwd_part_r    <= (i_park_sectors & ~park_fwd_held) != '0;
  end

  assign o_park_block       = park_block_r;
  assign o_park_fwd         = park_fwd_r;
  assign o_park_fwd_idx     = park_fwd_idx_r;
  assign o_park_fwd_sectors = park_fwd_sectors_r;
  assign o_park_fwd_part    = park_fwd_part_r;

  // DATA STORAGE
  logic [RAM_ADDR_W-1:0] ram_waddr;
  logic [RAM_ADDR_W-1:0] ram_raddr;
  logic [     RAM_W-1:0] ram_wdata;
  logic [     RAM_W-1:0] ram_rdata;
  logic                  rd_valid_r;  // a sector has been read since reset
  logic [      WB_W-1:0] rd_idx_r;
  logic [  SECTOR_W-1:0] rd_sector_r;
  logic                  rd_held;  // the sector read is one the entry holds

  assign ram_waddr = {i_wbd_wr.idx, i_wbd_wr.sector};
  assign ram_raddr = {i_rd_idx, i_rd_sector};
  assign ram_wdata = {i_wbd_wr.strobe, i_wbd_wr.data};

  bzm_ram_1r1w #(
    .DEPTH(RAM_DEPTH),
    .WIDTH(RAM_W)
  ) u_data_ram (
    .i_clk  (i_clk),
    .i_re   (i_rd_en),
    .i_raddr(ram_raddr),
    .o_rdata(ram_rdata),
    .i_we   (i_wbd_wr_valid),
    .i_waddr(ram_waddr),
    .i_wdata(ram_wdata),
    .i_wmask({RAM_W{1'b1}})
  );

  // Sectors inside a burst that the entry does not hold were never written, so
  // their data and strobes are forced to zero. The entry's sectors are looked up
  // with the registered read address, which keeps the late read select off the
  // lookup. They cannot change while the data is offered, because the entry stays
  // allocated until its B or, for a forward, while it is pinned.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r  <= 1'b0;
      rd_idx_r    <= '0;
      rd_sector_r <= '0;
    end else if (i_rd_en) begin
      rd_valid_r  <= 1'b1;
      rd_idx_r    <= i_rd_idx;
      rd_sector_r <= i_rd_sector;
    end
  end

  assign rd_held     = rd_valid_r && sectors_r[rd_idx_r][rd_sector_r];
  assign o_rd_data   = rd_held ? ram_rdata[SECTOR_BITS-1:0] : '0;
  assign o_rd_strobe = rd_held ? ram_rdata[RAM_W-1:SECTOR_BITS] : '0;

  // WRITE RESPONSES
  logic [LINE_W-1:0] b_line;

  assign b_line           = line_r[i_b_idx];
  assign o_wr_done_valid  = i_b_valid && !evict_r[i_b_idx] && !drop_r[i_b_idx];
  assign o_wr_done.id     = id_r[i_b_idx];
  assign o_wr_done.colour = colour_r[i_b_idx];
  assign o_wr_done.error  = i_b_error;
  assign o_evt_wr_error   = i_b_valid && i_b_error;

  // FAILED-WRITE TABLE
  logic [FWT_ENTRIES-1:0] fwt_valid_r;
  logic [FWT_ENTRIES-1:0] fwt_valid_nxt;
  logic [FWT_ENTRIES-1:0] fwt_kept;  // entries that survive a clear in this cycle
  logic [     LINE_W-1:0] fwt_line_r                                              [FWT_ENTRIES];
  logic                   fwt_present;
  logic                   fwt_room;
  logic [      FWT_W-1:0] fwt_slot;
  logic                   fwt_failed;
  logic                   fwt_insert;
  logic                   fwt_lookup_hit;
  logic                   fwt_ar_hit;
  logic                   fwt_hit_r;

  assign fwt_kept   = i_fwt_clear ? '0 : fwt_valid_r;
  assign fwt_failed = i_b_valid && i_b_error;
  assign fwt_room   = !(&fwt_kept);

  always_comb begin
    fwt_present    = 1'b0;
    fwt_lookup_hit = 1'b0;
    fwt_ar_hit     = 1'b0;
    fwt_slot       = '0;
    for (int k = 0; k < FWT_ENTRIES; k++) begin
      if (fwt_kept[k] && fwt_line_r[k] == b_line) begin
        fwt_present = 1'b1;
      end
      if (fwt_kept[k] && fwt_line_r[k] == i_lookup.line) begin
        fwt_lookup_hit = 1'b1;
      end
      if (fwt_kept[k] && fwt_line_r[k] == i_ar_line) begin
        fwt_ar_hit = 1'b1;
      end
    end
    for (int k = FWT_ENTRIES - 1; k >= 0; k--) begin
      if (!fwt_kept[k]) begin
        fwt_slot = FWT_W'(k);
      end
    end
  end

  assign fwt_insert     = fwt_failed && !fwt_present && fwt_room;
  assign o_evt_fwt_full = fwt_failed && !fwt_present && !fwt_room;

  always_comb begin
    fwt_valid_nxt = fwt_kept;
    if (fwt_insert) begin
      fwt_valid_nxt[fwt_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwt_valid_r <= '0;
      fwt_hit_r   <= 1'b0;
    end else begin
      fwt_valid_r <= fwt_valid_nxt;
      fwt_hit_r   <= i_lookup.valid && (fwt_lookup_hit || (fwt_insert && b_line == i_lookup.line));
    end
  end

  // Free rows take the line of every B, so an insertion only sets a valid bit and
  // the late error decision enables no row.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < FWT_ENTRIES; k++) begin
      if (!fwt_kept[k]) begin
        fwt_line_r[k] <= b_line;
      end
    end
  end

  // Only the line of a lookup matters here.
  logic unused_lookup;
  assign unused_lookup = ^{i_lookup.scope, i_lookup.sectors, i_lookup.group, i_lookup.is_write,
                           i_lookup.is_read, i_lookup.is_release, i_lookup.id};

  // Reads allocated before the line entered the table are answered with error
  // when they reach issue, and the reads already parked are told of the failure.
  assign o_ar_fwt_hit = fwt_ar_hit;
  assign o_wr_fail_valid = fwt_failed;
  assign o_wr_fail_line = b_line;

  assign o_t2_fwt_hit = fwt_hit_r;
  assign o_fwt_count = FWT_CNT_W'($countones(fwt_valid_r));

  // ASSERTIONS
`ifndef SYNTHESIS
  a_aw_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(aw_pick) && (aw_ready == '0 || aw_pick != '0))
  else $error("bzm_wb: AW pick not one ready entry");
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> o_free_count != '0 && !valid_r[o_free_idx])
  else $error("bzm_wb: allocation with no free entry");
  a_alloc_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> i_alloc.sectors != '0 || i_alloc.drop)
  else $error("bzm_wb: allocation holds no sector");
  a_drop_not_evict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !(i_alloc.drop && i_alloc.evict))
  else $error("bzm_wb: drop allocated as an eviction");
  a_empty_no_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_req_valid |-> !empty[o_aw_req_idx])
  else $error("bzm_wb: AW for a drop with nothing to write");
  a_empty_no_b :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> !empty[i_b_idx])
  else $error("bzm_wb: B for a drop with nothing to write");
  a_drop_answer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drop_rsp_valid |-> !(|(ahead_r[answer_idx] & live)))
  else $error("bzm_wb: drop answered before an older write of its line has its B");
  a_drop_answer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drop_rsp_valid && !i_drop_rsp_ready |=> o_drop_rsp_valid)
  else $error("bzm_wb: drop answer withdrawn before it was taken");
  a_drop_freed_once_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_drop_done_valid |=> !valid_r[$past(answer_idx)] || fresh_r[$past(answer_idx)])
  else $error("bzm_wb: drop entry kept after its answer");
  a_data_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wbd_wr_valid |-> valid_r[i_wbd_wr.idx] && !captured_r[i_wbd_wr.idx])
  else $error("bzm_wb: data written to entry %0d that is free or captured", i_wbd_wr.idx);
  a_capture_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_capture_valid |-> valid_r[i_capture_idx] && !captured_r[i_capture_idx])
  else $error("bzm_wb: capture of entry %0d that is free or captured", i_capture_idx);
  a_b_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_b_valid |-> live[i_b_idx] && aw_sent_r[i_b_idx])
  else $error("bzm_wb: B for entry %0d with no write outstanding", i_b_idx);
  a_read_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en |-> valid_r[i_rd_idx] && captured_r[i_rd_idx])
  else $error("bzm_wb: read of entry %0d that is free or not captured", i_rd_idx);
  a_pin_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pin_valid |-> valid_r[i_pin_idx] && evict_r[i_pin_idx])
  else $error("bzm_wb: pinned entry %0d is not a held eviction", i_pin_idx);

  // At most one write per line is between AW and B.
  for (genvar i = 0; i < WB_ENTRIES; i++) begin : g_line_order
    logic [WB_ENTRIES-1:0] same_line_sent;
    always_comb begin
      for (int j = 0; j < WB_ENTRIES; j++) begin
        same_line_sent[j] = j != i && live[j] && aw_sent_r[j] && line_r[j] == line_r[i];
      end
    end
    a_one_aw_per_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_aw_req_valid && i_aw_req_ready && o_aw_req_idx == WB_W'(i) |-> same_line_sent == '0)
    else $error("bzm_wb: second AW to line %h before the first B", line_r[i]);
  end

  // The read side relies on the line of the newest entry and on the entry that the
  // registered check names for a forward.
  logic fresh_line_known;

  always_comb begin
    fresh_line_known = 1'b1;
    for (int i = 0; i < WB_ENTRIES; i++) begin
      if (fresh_r[i] && line_r[i] != fresh_line_r) begin
        fresh_line_known = 1'b0;
      end
    end
  end

  a_fresh_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fresh_valid_r == (fresh_r != '0) && fresh_line_known)
  else $error("bzm_wb: newest entry and its line out of step");
  a_park_fwd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_fwd_r |-> valid_r[park_fwd_idx_r] && evict_r[park_fwd_idx_r] && captured_r[park_fwd_idx_r])
  else $error("bzm_wb: forward named from entry %0d, which is not a held eviction", park_fwd_idx_r);
  a_park_fwd_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(park_fwd))
  else $error("bzm_wb: parked head forwarded from two entries");
  a_park_fwd_sectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_fwd_r |-> park_fwd_sectors_r != '0 && (park_fwd_sectors_r & ~sectors_r[park_fwd_idx_r]) == '0)
  else $error("bzm_wb: forward from entry %0d of sectors it does not hold", park_fwd_idx_r);
  a_fwt_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwt_insert |-> !fwt_kept[fwt_slot])
  else $error("bzm_wb: failed-write table overflow");
  a_fwt_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_fwt_count) <= FWT_ENTRIES)
  else $error("bzm_wb: failed-write table count beyond its size");

  // Allocation order for the checks, kept apart from ahead_r
  logic [WB_ENTRIES-1:0] check_older_r[WB_ENTRIES];  // [i][j]: j allocated before i
  logic [WB_ENTRIES-1:0] aw_older_unsent;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < WB_ENTRIES; i++) begin
        check_older_r[i] <= '0;
      end
    end else if (i_alloc_valid) begin
      for (int i = 0; i < WB_ENTRIES; i++) begin
        check_older_r[i][alloc_idx] <= 1'b0;
      end
      check_older_r[alloc_idx] <= valid_r & ~(WB_ENTRIES'(1) << alloc_idx);
    end
  end

  always_comb begin
    aw_older_unsent = '0;
    for (int j = 0; j < WB_ENTRIES; j++) begin
      aw_older_unsent[j] = check_older_r[o_aw_req_idx][j] && live[j]
                           && line_r[j] == line_r[o_aw_req_idx];
    end
  end

  a_aw_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_req_valid && i_aw_req_ready |-> live[o_aw_req_idx] && captured_r[o_aw_req_idx]
    && !aw_sent_r[o_aw_req_idx] && aw_older_unsent == '0)
  else $error("bzm_wb: AW for entry %0d that is not captured, already sent or behind a write of its line",
              o_aw_req_idx);
  a_park_fwd_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_fwd_r |=> valid_r[$past(park_fwd_idx_r)])
  else $error("bzm_wb: entry %0d freed in the cycle after it was named for a forward",
              $past(park_fwd_idx_r));

  // COVER POINTS
  c_drop_empty_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |empty_done);
  c_drop_empty_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |(live & empty & ~fresh_r & ~empty_done));
  c_drop_answer_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_drop_rsp_valid && !i_drop_rsp_ready);
  c_drop_b_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid && i_b_error && drop_r[i_b_idx]);
  c_wb_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &valid_r);
  c_wb_full_forward :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &valid_r && i_pin_valid);
  c_bresp_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) fwt_failed);
  c_fwt_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &fwt_valid_r);
  c_fwt_full_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_fwt_full);
`endif

endmodule
