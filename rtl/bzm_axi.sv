// AXI4 master: read issue, fill routing, write address, data and response.
module bzm_axi
  import bzm_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_ar_valid,
  input  ar_req_t                       i_ar,
  output logic                          o_ar_ready,
  output logic       [      LINE_W-1:0] o_ar_check_line,
  output logic       [     SECTORS-1:0] o_ar_check_sectors,
  input  logic                          i_ar_block,
  input  logic                          i_ar_fwd,
  input  logic       [        WB_W-1:0] i_ar_fwd_idx,
  input  logic                          i_ar_fwt_hit,
  input  logic                          i_wr_fail_valid,
  input  logic       [      LINE_W-1:0] i_wr_fail_line,
  output logic       [      LINE_W-1:0] o_park_check_line,
  output logic       [     SECTORS-1:0] o_park_check_sectors,
  input  logic                          i_park_block,
  input  logic                          i_park_fwd,
  input  logic       [        WB_W-1:0] i_park_fwd_idx,
  output logic                          o_pin_valid,
  output logic       [        WB_W-1:0] o_pin_idx,
  output logic                          o_fill_valid,
  output fill_beat_t                    o_fill,
  input  logic                          i_fill_ready,
  output logic                          o_fill_failed_write,
  input  logic                          i_aw_req_valid,
  input  logic       [        WB_W-1:0] i_aw_req_idx,
  input  logic       [      LINE_W-1:0] i_aw_line,
  input  logic       [    SECTOR_W-1:0] i_aw_first,
  input  logic       [    SECTOR_W-1:0] i_aw_last,
  input  scope_e                        i_aw_scope,
  output logic                          o_aw_req_ready,
  output logic                          o_rd_en,
  output logic       [        WB_W-1:0] o_rd_idx,
  output logic       [    SECTOR_W-1:0] o_rd_sector,
  input  logic       [ SECTOR_BITS-1:0] i_rd_data,
  input  logic       [SECTOR_BYTES-1:0] i_rd_strobe,
  output logic                          o_b_valid,
  output logic       [        WB_W-1:0] o_b_idx,
  output logic                          o_b_error,
  output logic                          o_awvalid,
  input  logic                          i_awready,
  output logic       [    AXI_ID_W-1:0] o_awid,
  output logic       [      ADDR_W-1:0] o_awaddr,
  output logic       [   AXI_LEN_W-1:0] o_awlen,
  output logic       [             2:0] o_awsize,
  output logic       [             1:0] o_awburst,
  output logic       [             3:0] o_awcache,
  output logic       [             2:0] o_awprot,
  output logic       [  AXI_USER_W-1:0] o_awuser,
  output logic                          o_wvalid,
  input  logic                          i_wready,
  output logic       [  AXI_DATA_W-1:0] o_wdata,
  output logic       [  AXI_STRB_W-1:0] o_wstrb,
  output logic                          o_wlast,
  input  logic                          i_bvalid,
  output logic                          o_bready,
  input  logic       [    AXI_ID_W-1:0] i_bid,
  input  logic       [             1:0] i_bresp,
  output logic                          o_arvalid,
  input  logic                          i_arready,
  output logic       [    AXI_ID_W-1:0] o_arid,
  output logic       [      ADDR_W-1:0] o_araddr,
  output logic       [   AXI_LEN_W-1:0] o_arlen,
  output logic       [             2:0] o_arsize,
  output logic       [             1:0] o_arburst,
  output logic       [             3:0] o_arcache,
  output logic       [             2:0] o_arprot,
  output logic       [  AXI_USER_W-1:0] o_aruser,
  input  logic                          i_rvalid,
  output logic                          o_rready,
  input  logic       [    AXI_ID_W-1:0] i_rid,
  input  logic       [  AXI_DATA_W-1:0] i_rdata,
  input  logic       [             1:0] i_rresp,
  input  logic                          i_rlast,
  output logic                          o_evt_rd_beat,
  output logic                          o_evt_wr_beat
);

  // Normal non-cacheable non-bufferable, so that R and B come from the final
  // destination and a B means the write is visible at its scope.
  localparam logic [3:0] AXI_CACHE = 4'b0010;
  localparam logic [2:0] AXI_PROT = 3'b010;  // unprivileged, non-secure, data
  localparam int unsigned PARK_ENTRIES = 4;
  localparam int unsigned PARK_W = 2;
  localparam int unsigned PARK_CNT_W = 3;
  localparam int unsigned WQ_ENTRIES = WB_ENTRIES;

  typedef struct packed {
    logic [WB_W-1:0]     idx;
    logic [SECTOR_W-1:0] first;
    logic [SECTOR_W-1:0] last;
  } w_job_t;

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

  function automatic logic [SECTOR_W-1:0] last_sector(input logic [SECTORS-1:0] sectors);
    logic [SECTOR_W-1:0] last;
    last = '0;
    for (int s = 0; s < SECTORS; s++) begin
      if (sectors[s]) begin
        last = SECTOR_W'(s);
      end
    end
    return last;
  endfunction

  function automatic logic [ADDR_W-1:0] sector_addr(input logic [LINE_W-1:0] line,
                                                    input logic [SECTOR_W-1:0] sector);
    return {line, sector, 5'd0};
  endfunction

  // PARKED READS
  // A ring of four with a copy of its head in registers, so the write buffer checks
  // the head straight from flops and a pop reloads only that copy.
  ar_req_t                    park_q_r        [PARK_ENTRIES];
  ar_req_t                    park_head_r;
  logic    [PARK_ENTRIES-1:0] park_valid_r;
  logic    [PARK_ENTRIES-1:0] park_valid_nxt;
  logic    [PARK_ENTRIES-1:0] park_fail_r;
  logic    [PARK_ENTRIES-1:0] park_fail_nxt;
  logic                       park_head_fail;
  logic                       new_fail;
  logic    [      PARK_W-1:0] park_head_idx_r;
  logic    [      PARK_W-1:0] park_tail_r;
  logic    [  PARK_CNT_W-1:0] park_count_r;
  ar_req_t                    park_second;
  logic                       park_any;
  logic                       park_room;
  logic                       park_ready;
  logic                       park_prio_r;
  logic    [PARK_ENTRIES-1:0] park_line_hit;
  logic                       park_same_line;
  logic                       park_to_ar;
  logic                       park_to_fwd;
  logic                       park_pop;
  logic                       park_push;

  // READ ISSUE
  logic                       ar_free;
  logic                       fwd_free;
  logic                       new_in_wb;
  logic                       new_to_ar;
  logic                       ar_load;
  ar_req_t                    ar_next;
  logic                       arvalid_r;
  logic    [    AXI_ID_W-1:0] arid_r;
  logic    [      ADDR_W-1:0] araddr_r;
  logic    [   AXI_LEN_W-1:0] arlen_r;
  logic    [  AXI_USER_W-1:0] aruser_r;
  logic    [    SECTOR_W-1:0] ar_first_r;

  // FORWARDED FILLS
  logic                       fwd_start;
  logic                       fwd_busy_r;
  logic    [     ENTRY_W-1:0] fwd_entry_r;
  logic    [        WB_W-1:0] fwd_idx_r;
  logic    [     SECTORS-1:0] fwd_left_r;
  logic    [    SECTOR_W-1:0] fwd_sector;
  logic                       fwd_fail_r;

  assign park_any             = park_count_r != '0;
  assign park_room            = 32'(park_count_r) < PARK_ENTRIES;
  assign park_second          = park_q_r[park_head_idx_r+1'b1];

  // A new read is checked for its line alone. Its fetch sectors may still grow by a
  // merge in the cycle it arrives, too late for the check, so a read that finds its
  // line in the write buffer parks, and the parked head is checked with its sectors.
  assign o_ar_check_line      = i_ar.line;
  assign o_ar_check_sectors   = '1;
  assign o_park_check_line    = park_head_r.line;
  assign o_park_check_sectors = park_head_r.fetch;

  always_comb begin
    for (int k = 0; k < PARK_ENTRIES; k++) begin
      park_line_hit[k] = park_valid_r[k] && park_q_r[k].line == i_ar.line;
    end
  end

  assign park_same_line = |park_line_hit;
  assign park_head_fail = park_fail_r[park_head_idx_r];
  assign ar_free = !arvalid_r || i_arready;
  assign fwd_free = !fwd_busy_r;

  // A new read on another line goes ahead of the parked head, except in the cycle
  // after the head was free to go and did not, so the head cannot starve. The
  // priority is a register, so o_ar_ready never waits for the check of the head.
  // A head whose line had a failed write is answered by the forward engine with
  // error beats and never reaches AR.
  assign park_ready  = park_any && !park_head_fail && !i_park_block && !i_park_fwd;
  assign park_to_fwd = park_any && (park_head_fail || i_park_fwd) && fwd_free;
  assign new_in_wb   = i_ar_block || i_ar_fwd || i_ar_fwt_hit;
  assign new_to_ar   = i_ar_valid && !park_same_line && !new_in_wb && ar_free && !park_prio_r;
  assign park_to_ar  = park_ready && ar_free && !new_to_ar;
  assign park_pop    = park_to_ar || park_to_fwd;
  assign park_push   = i_ar_valid && park_room && (park_same_line || new_in_wb);
  assign o_ar_ready  = new_to_ar || park_push;

  assign ar_load = park_to_ar || new_to_ar;
  assign ar_next = park_to_ar ? park_head_r : i_ar;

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
  // A write whose B fails is still live in its cycle, so every read of its line
  // is parked behind it by then and is marked here.
  assign new_fail = i_ar_fwt_hit || (i_wr_fail_valid && i_wr_fail_line == i_ar.line);

  always_comb begin
    for (int k = 0; k < PARK_ENTRIES; k++) begin
      park_fail_nxt[k] = park_fail_r[k] || (i_wr_fail_valid && park_q_r[k].line == i_wr_fail_line);
    end
    if (park_push) begin
      park_fail_nxt[park_tail_r] = new_fail;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      park_valid_r    <= '0;
      park_fail_r     <= '0;
      park_head_idx_r <= '0;
      park_tail_r     <= '0;
      park_count_r    <= '0;
      park_prio_r     <= 1'b0;
    end else begin
      park_valid_r    <= park_valid_nxt;
      park_fail_r     <= park_fail_nxt;
      park_head_idx_r <= park_head_idx_r + PARK_W'(park_pop);
      park_tail_r     <= park_tail_r + PARK_W'(park_push);
      park_count_r    <= park_count_r + PARK_CNT_W'(park_push) - PARK_CNT_W'(park_pop);
      park_prio_r     <= park_ready && !park_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (park_push) begin
      park_q_r[park_tail_r] <= i_ar;
    end
    if (park_pop) begin
      park_head_r <= park_count_r == PARK_CNT_W'(1) ? i_ar : park_second;
    end else if (park_push && !park_any) begin
      park_head_r <= i_ar;
    end
  end

  // READ ADDRESS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (ar_load) begin
      arvalid_r <= 1'b1;
    end else if (i_arready) begin
      arvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      arid_r     <= AXI_ID_W'(ar_next.entry);
      araddr_r   <= sector_addr(ar_next.line, first_sector(ar_next.fetch));
      arlen_r    <= AXI_LEN_W'(last_sector(ar_next.fetch) - first_sector(ar_next.fetch));
      aruser_r   <= AXI_USER_W'(ar_next.scope);
      ar_first_r <= first_sector(ar_next.fetch);
    end
  end

  assign o_arvalid = arvalid_r;
  assign o_arid    = arid_r;
  assign o_araddr  = araddr_r;
  assign o_arlen   = arlen_r;
  assign o_arsize  = AXI_SIZE_32B;
  assign o_arburst = AXI_BURST_INCR;
  assign o_arcache = AXI_CACHE;
  assign o_arprot  = AXI_PROT;
  assign o_aruser  = aruser_r;

  // READ DATA
  logic       [SECTOR_W-1:0] start_r          [ENTRIES];
  logic       [SECTOR_W-1:0] beat_r           [ENTRIES];
  logic                      rready_r;
  logic                      r_accept;
  fill_beat_t                r_in;
  fill_beat_t                r_main_r;
  fill_beat_t                r_skid_r;
  logic                      r_main_valid_r;
  logic                      r_skid_valid_r;
  logic                      r_skid_valid_nxt;
  logic                      r_pop;

  assign r_accept = i_rvalid && rready_r;

  assign r_in.entry = ENTRY_W'(i_rid);
  assign r_in.sector = start_r[i_rid] + beat_r[i_rid];
  assign r_in.last = i_rlast;
  assign r_in.error = i_rresp[1];
  assign r_in.data = i_rdata;

  always_ff @(posedge i_clk) begin
    if (o_arvalid && i_arready) begin
      start_r[o_arid] <= ar_first_r;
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
    end else if (r_accept && r_main_valid_r) begin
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
        r_main_valid_r <= r_skid_valid_r || r_accept;
      end else if (r_accept) begin
        r_main_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_pop) begin
      r_main_r <= r_skid_valid_r ? r_skid_r : r_in;
    end else if (r_accept && !r_main_valid_r) begin
      r_main_r <= r_in;
    end
    if (r_accept && r_main_valid_r && !r_pop) begin
      r_skid_r <= r_in;
    end
  end

  assign o_rready      = rready_r;
  assign o_evt_rd_beat = r_accept;

  // WRITE ADDRESS
  w_job_t                  wq_r       [WQ_ENTRIES];
  logic   [      WB_W-1:0] wq_head_r;
  logic   [      WB_W-1:0] wq_tail_r;
  logic   [  WB_CNT_W-1:0] wq_count_r;
  w_job_t                  wq_head;
  logic                    wq_push;
  logic                    wq_pop;
  logic                    aw_load;
  logic                    awvalid_r;
  logic   [  AXI_ID_W-1:0] awid_r;
  logic   [    ADDR_W-1:0] awaddr_r;
  logic   [ AXI_LEN_W-1:0] awlen_r;
  logic   [AXI_USER_W-1:0] awuser_r;

  assign o_aw_req_ready = (!awvalid_r || i_awready) && 32'(wq_count_r) < WQ_ENTRIES;
  assign aw_load        = i_aw_req_valid && o_aw_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (aw_load) begin
      awvalid_r <= 1'b1;
    end else if (i_awready) begin
      awvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      awid_r   <= AXI_ID_W'(i_aw_req_idx);
      awaddr_r <= sector_addr(i_aw_line, i_aw_first);
      awlen_r  <= AXI_LEN_W'(i_aw_last - i_aw_first);
      awuser_r <= AXI_USER_W'(i_aw_scope);
    end
  end

  assign o_awvalid = awvalid_r;
  assign o_awid    = awid_r;
  assign o_awaddr  = awaddr_r;
  assign o_awlen   = awlen_r;
  assign o_awsize  = AXI_SIZE_32B;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awcache = AXI_CACHE;
  assign o_awprot  = AXI_PROT;
  assign o_awuser  = awuser_r;

  // W beats may lead their AW, so the job is queued when the AW is loaded.
  assign wq_push = aw_load;
  assign wq_head = wq_r[wq_head_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_head_r  <= '0;
      wq_tail_r  <= '0;
      wq_count_r <= '0;
    end else begin
      wq_head_r  <= wq_head_r + WB_W'(wq_pop);
      wq_tail_r  <= wq_tail_r + WB_W'(wq_push);
      wq_count_r <= wq_count_r + WB_CNT_W'(wq_push) - WB_CNT_W'(wq_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_push) begin
      wq_r[wq_tail_r] <= '{idx: i_aw_req_idx, first: i_aw_first, last: i_aw_last};
    end
  end

  // WRITE BUFFER READ PORT
  // The buffer's read register is the output stage of both W and forwarded
  // fills. A new read is issued only when the beat it holds leaves this cycle.
  logic                w_beat_r;
  logic                w_last_r;
  logic                w_accept;
  logic [SECTOR_W-1:0] w_offset_r;
  logic [SECTOR_W-1:0] w_sector;
  logic                w_want;
  logic                w_grant;
  logic                f_beat_r;
  logic                f_last_r;
  logic [SECTOR_W-1:0] f_sector_r;
  logic                f_accept;
  logic                f_want;
  logic                f_grant;
  logic                read_free;
  logic                read_prefer_fwd_r;

  assign w_sector    = wq_head.first + w_offset_r;
  assign w_want      = wq_count_r != '0;
  assign f_want      = fwd_busy_r && fwd_left_r != '0;
  assign w_accept    = w_beat_r && i_wready;
  assign read_free   = !(w_beat_r && !w_accept) && !(f_beat_r && !f_accept);
  assign w_grant     = read_free && w_want && (!f_want || !read_prefer_fwd_r);
  assign f_grant     = read_free && f_want && !w_grant;
  assign wq_pop      = w_grant && w_sector == wq_head.last;
  assign fwd_sector  = first_sector(fwd_left_r);

  assign o_rd_en     = w_grant || (f_grant && !fwd_fail_r);
  assign o_rd_idx    = w_grant ? wq_head.idx : fwd_idx_r;
  assign o_rd_sector = w_grant ? w_sector : fwd_sector;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r          <= 1'b0;
      w_last_r          <= 1'b0;
      w_offset_r        <= '0;
      f_beat_r          <= 1'b0;
      f_last_r          <= 1'b0;
      f_sector_r        <= '0;
      read_prefer_fwd_r <= 1'b0;
    end else begin
      if (w_grant) begin
        w_beat_r   <= 1'b1;
        w_last_r   <= wq_pop;
        w_offset_r <= wq_pop ? '0 : w_offset_r + 1'b1;
      end else if (w_accept) begin
        w_beat_r <= 1'b0;
      end
      if (f_grant) begin
        f_beat_r   <= 1'b1;
        f_sector_r <= fwd_sector;
        f_last_r   <= (fwd_left_r & ~(SECTORS'(1) << fwd_sector)) == '0;
      end else if (f_accept) begin
        f_beat_r <= 1'b0;
      end
      if (w_grant && f_want) begin
        read_prefer_fwd_r <= 1'b1;
      end else if (f_grant) begin
        read_prefer_fwd_r <= 1'b0;
      end
    end
  end

  assign o_wvalid      = w_beat_r;
  assign o_wdata       = i_rd_data;
  assign o_wstrb       = i_rd_strobe;
  assign o_wlast       = w_last_r;
  assign o_evt_wr_beat = w_accept;

  // FORWARD ENGINE
  // The eviction stays pinned in the write buffer until its last beat has left,
  // because its B may arrive while the beats are still being read. Error beats
  // take the same slots but read nothing and pin nothing.
  assign fwd_start     = park_to_fwd;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_busy_r <= 1'b0;
      fwd_fail_r <= 1'b0;
      fwd_left_r <= '0;
    end else begin
      if (fwd_start) begin
        fwd_busy_r <= 1'b1;
        fwd_fail_r <= park_head_fail;
        fwd_left_r <= park_head_r.fetch;
      end else begin
        if (f_accept && f_last_r) begin
          fwd_busy_r <= 1'b0;
        end
        if (f_grant) begin
          fwd_left_r <= fwd_left_r & ~(SECTORS'(1) << fwd_sector);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_start) begin
      fwd_entry_r <= park_head_r.entry;
      fwd_idx_r   <= i_park_fwd_idx;
    end
  end

  assign o_pin_valid = fwd_busy_r && !fwd_fail_r;
  assign o_pin_idx   = fwd_idx_r;

  // A new read is never forwarded directly, so its entry index goes unused.
  logic unused_ar_fwd_idx;
  assign unused_ar_fwd_idx = ^i_ar_fwd_idx;

  // FILL PORT
  // R beats and forwarded beats take turns when both wait. A beat offered and
  // not taken stays on the port until it is taken.
  logic       fill_hold_r;
  logic       fill_hold_fwd_r;
  logic       fill_prefer_fwd_r;
  logic       fill_fwd;
  fill_beat_t f_beat;
  fill_beat_t fail_beat;

  assign fill_fwd = fill_hold_r ? fill_hold_fwd_r
                                : f_beat_r && (!r_main_valid_r || fill_prefer_fwd_r);

  assign f_beat.entry = fwd_entry_r;
  assign f_beat.sector = f_sector_r;
  assign f_beat.last = f_last_r;
  assign f_beat.error = 1'b0;
  assign f_beat.data = i_rd_data;

  assign fail_beat.entry = fwd_entry_r;
  assign fail_beat.sector = f_sector_r;
  assign fail_beat.last = f_last_r;
  assign fail_beat.error = 1'b1;
  assign fail_beat.data = '0;

  assign o_fill_valid = r_main_valid_r || f_beat_r;
  assign o_fill = !fill_fwd ? r_main_r : fwd_fail_r ? fail_beat : f_beat;
  assign o_fill_failed_write = fill_fwd && fwd_fail_r;
  assign f_accept = fill_fwd && i_fill_ready;
  assign r_pop = !fill_fwd && r_main_valid_r && i_fill_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_hold_r       <= 1'b0;
      fill_hold_fwd_r   <= 1'b0;
      fill_prefer_fwd_r <= 1'b0;
    end else begin
      fill_hold_r     <= o_fill_valid && !i_fill_ready;
      fill_hold_fwd_r <= fill_fwd;
      if (f_accept) begin
        fill_prefer_fwd_r <= 1'b0;
      end else if (r_pop) begin
        fill_prefer_fwd_r <= 1'b1;
      end
    end
  end

  // WRITE RESPONSE
  logic            bready_r;
  logic            b_valid_r;
  logic [WB_W-1:0] b_idx_r;
  logic            b_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r  <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      bready_r  <= 1'b1;
      b_valid_r <= i_bvalid && bready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bvalid && bready_r) begin
      b_idx_r   <= WB_W'(i_bid);
      b_error_r <= i_bresp[1];
    end
  end

  assign o_bready  = bready_r;
  assign o_b_valid = b_valid_r;
  assign o_b_idx   = b_idx_r;
  assign o_b_error = b_error_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(
    {o_awid, o_awaddr, o_awlen, o_awuser}
  ))
  else $error("bzm_axi: AW changed before AWREADY");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
    {o_wdata, o_wstrb, o_wlast}
  ))
  else $error("bzm_axi: W changed before WREADY");
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(
    {o_arid, o_araddr, o_arlen, o_aruser}
  ))
  else $error("bzm_axi: AR changed before ARREADY");
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && !o_rready |=> i_rvalid && $stable(
    {i_rid, i_rdata, i_rresp, i_rlast}
  ))
  else $error("bzm_axi: R changed before RREADY");
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && !o_bready |=> i_bvalid && $stable(
    {i_bid, i_bresp}
  ))
  else $error("bzm_axi: B changed before BREADY");
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
    o_fill
  ))
  else $error("bzm_axi: fill beat changed before it was taken");
  a_park_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park_push |-> !park_valid_r[park_tail_r])
  else $error("bzm_axi: parked read queue overflow");
  a_park_head_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_any |-> park_head_r == park_q_r[park_head_idx_r])
  else $error("bzm_axi: parked head copy differs from the queue head");
  a_wq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_push |-> 32'(wq_count_r) < WQ_ENTRIES)
  else $error("bzm_axi: W job queue overflow");
  a_fetch_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ar_valid && o_ar_ready |-> i_ar.fetch != '0)
  else $error("bzm_axi: read of entry %0d fetches no sector", i_ar.entry);
  a_check_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ar_valid |-> !(i_ar_block && i_ar_fwd)) and (park_any |-> !(i_park_block && i_park_fwd)))
  else $error("bzm_axi: read both blocked and forwarded");
  a_bid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> 32'(i_bid) < WB_ENTRIES)
  else $error("bzm_axi: BID %0d beyond the write buffer", i_bid);

  // Burst tracking for the checks
  logic [   ENTRIES-1:0] rd_busy_r;
  logic [ AXI_LEN_W-1:0] rd_len_r     [   ENTRIES];
  logic [ AXI_LEN_W-1:0] rd_count_r   [   ENTRIES];
  logic [WB_ENTRIES-1:0] wr_busy_r;
  logic [ AXI_LEN_W-1:0] w_len_r      [WQ_ENTRIES];
  logic [      WB_W-1:0] w_len_head_r;
  logic [      WB_W-1:0] w_len_tail_r;
  logic [ AXI_LEN_W-1:0] w_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r <= '0;
      wr_busy_r <= '0;
      w_count_r <= '0;
      w_len_head_r <= '0;
      w_len_tail_r <= '0;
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
      if (o_awvalid && i_awready) begin
        wr_busy_r[o_awid[WB_W-1:0]] <= 1'b1;
      end
      if (i_bvalid && o_bready) begin
        wr_busy_r[i_bid[WB_W-1:0]] <= 1'b0;
      end
      if (aw_load) begin
        w_len_r[w_len_tail_r] <= AXI_LEN_W'(i_aw_last - i_aw_first);
        w_len_tail_r <= w_len_tail_r + 1'b1;
      end
      if (w_accept) begin
        w_count_r <= o_wlast ? '0 : w_count_r + 1'b1;
        if (o_wlast) begin
          w_len_head_r <= w_len_head_r + 1'b1;
        end
      end
    end
  end

  a_one_read_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && i_arready |-> !rd_busy_r[o_arid])
  else $error("bzm_axi: second read burst on ARID %0d", o_arid);
  a_r_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_accept |-> rd_busy_r[i_rid])
  else $error("bzm_axi: R beat for ARID %0d with no burst", i_rid);
  a_r_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_accept |-> i_rlast == (rd_count_r[i_rid] == rd_len_r[i_rid]))
  else $error("bzm_axi: RLAST out of place on ARID %0d", i_rid);
  a_one_write_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && i_awready |-> !wr_busy_r[o_awid[WB_W-1:0]])
  else $error("bzm_axi: second write burst on AWID %0d", o_awid);
  a_b_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && o_bready |-> wr_busy_r[i_bid[WB_W-1:0]])
  else $error("bzm_axi: B for AWID %0d with no write", i_bid);
  a_w_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_accept |-> o_wlast == (w_count_r == w_len_r[w_len_head_r]))
  else $error("bzm_axi: W beat count differs from AWLEN+1");
`endif

endmodule
