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
  output logic       [   SECTORS-1:0] o_ar_check_sectors,
  input  logic                        i_ar_block,
  input  logic                        i_ar_fwd,
  input  logic                        i_ar_fwt_hit,
  input  logic                        i_wr_fail_valid,
  input  logic       [    LINE_W-1:0] i_wr_fail_line,
  output logic       [    LINE_W-1:0] o_park_check_line,
  output logic       [   SECTORS-1:0] o_park_check_sectors,
  input  logic                        i_park_block,
  input  logic                        i_park_fwd,
  input  logic                        i_fwd_free,
  output logic                        o_fwd_start,
  output logic       [   ENTRY_W-1:0] o_fwd_entry,
  output logic       [   SECTORS-1:0] o_fwd_fetch,
  output logic                        o_fwd_fail,
  output logic                        o_beat_valid,
  output fill_beat_t                  o_beat,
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

  localparam int unsigned PARK_ENTRIES = 4;
  localparam int unsigned PARK_W = 2;
  localparam int unsigned PARK_CNT_W = 3;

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

  // The fetch sectors of a new read can arrive late in the cycle, so the burst length
  // is formed from the spans between set sectors rather than by a subtract.
  function automatic logic [AXI_LEN_W-1:0] burst_len(input logic [SECTORS-1:0] sectors);
    logic [SECTORS-1:0] span;
    logic [AXI_LEN_W-1:0] len;
    span = '0;
    for (int d = 1; d < SECTORS; d++) begin
      for (int s = 0; s + d < SECTORS; s++) begin
        span[d] = span[d] | (sectors[s] & sectors[s+d]);
      end
    end
    len = '0;
    for (int d = 1; d < SECTORS; d++) begin
      if (span[d]) begin
        len = AXI_LEN_W'(d);
      end
    end
    return len;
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

  // A new read on another line goes ahead of the parked head, except in the cycle
  // after the head was free to go and did not, so the head cannot starve. The
  // priority is a register, so o_ar_ready never waits for the check of the head.
  // A head marked failed goes to the forward engine for error beats, never to AR.
  assign park_ready  = park_any && !park_head_fail && !i_park_block && !i_park_fwd;
  assign park_to_fwd = park_any && (park_head_fail || i_park_fwd) && i_fwd_free;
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
  // The failing write is still live in the cycle of its B, so no read of its line
  // leaves for AR then. Reads parked by that cycle are marked here, and later ones
  // find the line in the failed-write table.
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

  assign o_fwd_start = park_to_fwd;
  assign o_fwd_entry = park_head_r.entry;
  assign o_fwd_fetch = park_head_r.fetch;
  assign o_fwd_fail  = park_head_fail;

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
      arlen_r    <= burst_len(ar_next.fetch);
      aruser_r   <= AXI_USER_W'(ar_next.scope);
      ar_first_r <= first_sector(ar_next.fetch);
    end
  end

  assign o_arvalid = arvalid_r;
  assign o_arid    = arid_r;
  assign o_araddr  = araddr_r;
  assign o_arlen   = arlen_r;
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
  assign r_pop = i_beat_pop;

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

  assign o_beat_valid  = r_main_valid_r;
  assign o_beat        = r_main_r;
  assign o_rready      = rready_r;
  assign o_evt_rd_beat = r_accept;

  // ASSERTIONS
`ifndef SYNTHESIS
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
  a_park_head_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    park_any |-> park_head_r == park_q_r[park_head_idx_r])
  else $error("bzm_axi_read: parked head copy differs from the queue head");
  a_fetch_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ar_valid && o_ar_ready |-> i_ar.fetch != '0)
  else $error("bzm_axi_read: read of entry %0d fetches no sector", i_ar.entry);
  a_check_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ar_valid |-> !(i_ar_block && i_ar_fwd)) and (park_any |-> !(i_park_block && i_park_fwd)))
  else $error("bzm_axi_read: read both blocked and forwarded");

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

  // COVER POINTS
  c_read_waits_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ar_valid && i_ar_block);
  c_read_from_eviction :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ar_valid && i_ar_fwd);
  c_parked_read_fails :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) park_to_fwd && park_head_fail);
  c_rresp_slverr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_accept && i_rresp == 2'b10);
  c_rresp_decerr :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) r_accept && i_rresp == 2'b11);
`endif

endmodule
