// AXI4 master: read and write sides, the write buffer read port and the fill port.
module bzm_axi
  import bzm_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_ar_valid,
  input  ar_req_t                       i_ar,
  output logic                          o_ar_ready,
  output logic       [      LINE_W-1:0] o_ar_check_line,
  input  logic                          i_ar_hit,
  input  logic                          i_ar_fwt_hit,
  input  logic                          i_fresh_valid,
  input  logic       [      LINE_W-1:0] i_fresh_line,
  input  logic                          i_wr_fail_valid,
  input  logic       [      LINE_W-1:0] i_wr_fail_line,
  output logic       [      LINE_W-1:0] o_park_check_line,
  output logic       [     SECTORS-1:0] o_park_check_sectors,
  output logic                          o_park_check_split,
  input  logic                          i_park_block,
  input  logic                          i_park_fwd,
  input  logic       [        WB_W-1:0] i_park_fwd_idx,
  input  logic       [     SECTORS-1:0] i_park_fwd_sectors,
  input  logic                          i_park_fwd_part,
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

  // READ SIDE
  logic                     fwd_start;
  logic       [ENTRY_W-1:0] fwd_entry;
  logic       [SECTORS-1:0] fwd_fetch;
  logic                     fwd_split;
  logic                     fwd_read_fail;
  logic                     fwd_free;
  logic                     split_free;
  logic                     r_beat_valid;
  fill_beat_t               r_beat;
  logic                     r_beat_split;
  logic                     split_fwd_open_r;
  logic                     split_rd_open_r;
  logic       [ENTRY_W-1:0] split_entry_r;
  logic                     r_pop;

  bzm_axi_read u_read (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_ar_valid          (i_ar_valid),
    .i_ar                (i_ar),
    .o_ar_ready          (o_ar_ready),
    .o_ar_check_line     (o_ar_check_line),
    .i_ar_hit            (i_ar_hit),
    .i_ar_fwt_hit        (i_ar_fwt_hit),
    .i_fresh_valid       (i_fresh_valid),
    .i_fresh_line        (i_fresh_line),
    .i_wr_fail_valid     (i_wr_fail_valid),
    .i_wr_fail_line      (i_wr_fail_line),
    .o_park_check_line   (o_park_check_line),
    .o_park_check_sectors(o_park_check_sectors),
    .o_park_check_split  (o_park_check_split),
    .i_park_block        (i_park_block),
    .i_park_fwd          (i_park_fwd),
    .i_park_fwd_sectors  (i_park_fwd_sectors),
    .i_park_fwd_part     (i_park_fwd_part),
    .i_fwd_free          (fwd_free),
    .i_split_free        (split_free),
    .o_fwd_start         (fwd_start),
    .o_fwd_entry         (fwd_entry),
    .o_fwd_fetch         (fwd_fetch),
    .o_fwd_split         (fwd_split),
    .o_fwd_fail          (fwd_read_fail),
    .i_split_open        (split_rd_open_r),
    .i_split_entry       (split_entry_r),
    .o_beat_valid        (r_beat_valid),
    .o_beat              (r_beat),
    .o_beat_split        (r_beat_split),
    .i_beat_pop          (r_pop),
    .o_arvalid           (o_arvalid),
    .i_arready           (i_arready),
    .o_arid              (o_arid),
    .o_araddr            (o_araddr),
    .o_arlen             (o_arlen),
    .o_aruser            (o_aruser),
    .i_rvalid            (i_rvalid),
    .o_rready            (o_rready),
    .i_rid               (i_rid),
    .i_rdata             (i_rdata),
    .i_rresp             (i_rresp),
    .i_rlast             (i_rlast),
    .o_evt_rd_beat       (o_evt_rd_beat)
  );

  assign o_arsize  = AXI_SIZE_32B;
  assign o_arburst = AXI_BURST_INCR;
  assign o_arcache = AXI_CACHE;
  assign o_arprot  = AXI_PROT;

  // WRITE SIDE
  logic                job_valid;
  logic [    WB_W-1:0] job_idx;
  logic [SECTOR_W-1:0] job_first;
  logic [SECTOR_W-1:0] job_last;
  logic                wq_pop;

  bzm_axi_write u_write (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_aw_req_valid(i_aw_req_valid),
    .i_aw_req_idx  (i_aw_req_idx),
    .i_aw_line     (i_aw_line),
    .i_aw_first    (i_aw_first),
    .i_aw_last     (i_aw_last),
    .i_aw_scope    (i_aw_scope),
    .o_aw_req_ready(o_aw_req_ready),
    .o_job_valid   (job_valid),
    .o_job_idx     (job_idx),
    .o_job_first   (job_first),
    .o_job_last    (job_last),
    .i_job_pop     (wq_pop),
    .o_b_valid     (o_b_valid),
    .o_b_idx       (o_b_idx),
    .o_b_error     (o_b_error),
    .o_awvalid     (o_awvalid),
    .i_awready     (i_awready),
    .o_awid        (o_awid),
    .o_awaddr      (o_awaddr),
    .o_awlen       (o_awlen),
    .o_awuser      (o_awuser),
    .i_bvalid      (i_bvalid),
    .o_bready      (o_bready),
    .i_bid         (i_bid),
    .i_bresp       (i_bresp)
  );

  assign o_awsize  = AXI_SIZE_32B;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awcache = AXI_CACHE;
  assign o_awprot  = AXI_PROT;

  // FORWARDED FILLS
  logic                fwd_busy_r;
  logic [ ENTRY_W-1:0] fwd_entry_r;
  logic [    WB_W-1:0] fwd_idx_r;
  logic [ SECTORS-1:0] fwd_left_r;
  logic [SECTOR_W-1:0] fwd_sector;
  logic                fwd_fail_r;

  // A fill made of forwarded beats and R beats: the part that finishes first
  // sends its last beat without the last flag. The read side marks the R beats
  // of that entry as they arrive.
  logic                f_last;
  logic                r_last;

  assign fwd_free   = !fwd_busy_r;
  assign split_free = !split_fwd_open_r && !split_rd_open_r;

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

  assign w_sector    = job_first + w_offset_r;
  assign w_want      = job_valid;
  assign f_want      = fwd_busy_r && fwd_left_r != '0;
  assign w_accept    = w_beat_r && i_wready;
  assign read_free   = !(w_beat_r && !w_accept) && !(f_beat_r && !f_accept);
  assign w_grant     = read_free && w_want && (!f_want || !read_prefer_fwd_r);
  assign f_grant     = read_free && f_want && !w_grant;
  assign wq_pop      = w_grant && w_sector == job_last;
  assign fwd_sector  = first_sector(fwd_left_r);

  assign o_rd_en     = w_grant || (f_grant && !fwd_fail_r);
  assign o_rd_idx    = w_grant ? job_idx : fwd_idx_r;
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_busy_r <= 1'b0;
      fwd_fail_r <= 1'b0;
      fwd_left_r <= '0;
    end else begin
      if (fwd_start) begin
        fwd_busy_r <= 1'b1;
        fwd_fail_r <= fwd_read_fail;
        fwd_left_r <= fwd_fetch;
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
      fwd_entry_r <= fwd_entry;
      fwd_idx_r   <= i_park_fwd_idx;
    end
  end

  assign o_pin_valid = fwd_busy_r && !fwd_fail_r;
  assign o_pin_idx   = fwd_idx_r;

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
                                : f_beat_r && (!r_beat_valid || fill_prefer_fwd_r);

  assign f_last = f_last_r && !(split_fwd_open_r && split_rd_open_r);
  assign r_last = r_beat.last && !(r_beat_split && split_fwd_open_r);

  assign f_beat.entry = fwd_entry_r;
  assign f_beat.sector = f_sector_r;
  assign f_beat.last = f_last;
  assign f_beat.error = 1'b0;
  assign f_beat.data = i_rd_data;

  assign fail_beat.entry = fwd_entry_r;
  assign fail_beat.sector = f_sector_r;
  assign fail_beat.last = f_last_r;
  assign fail_beat.error = 1'b1;
  assign fail_beat.data = '0;

  always_comb begin
    o_fill = r_beat;
    o_fill.last = r_last;
    if (fill_fwd) begin
      o_fill = fwd_fail_r ? fail_beat : f_beat;
    end
  end

  assign o_fill_valid = r_beat_valid || f_beat_r;
  assign o_fill_failed_write = fill_fwd && fwd_fail_r;
  assign f_accept = fill_fwd && i_fill_ready;
  assign r_pop = !fill_fwd && r_beat_valid && i_fill_ready;

  // Only one entry can have a part forwarded at a time, and its R beats come only
  // after the forward has started, so the flags are set before any beat of it
  // and stay set until its last R beat has been taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_fwd_open_r <= 1'b0;
      split_rd_open_r  <= 1'b0;
    end else if (fwd_start && fwd_split) begin
      split_fwd_open_r <= 1'b1;
      split_rd_open_r  <= 1'b1;
    end else begin
      if (f_accept && f_last_r && split_fwd_open_r) begin
        split_fwd_open_r <= 1'b0;
      end
      if (r_pop && r_beat.last && r_beat_split) begin
        split_rd_open_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fwd_start && fwd_split) begin
      split_entry_r <= fwd_entry;
    end
  end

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

  // ASSERTIONS
`ifndef SYNTHESIS
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(
      {o_wdata, o_wstrb, o_wlast}
  ))
  else $error("bzm_axi: W changed before WREADY");
  a_split_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fwd_start && fwd_split |-> !split_fwd_open_r && !split_rd_open_r && !fwd_read_fail)
  else $error("bzm_axi: part forward started while another is open");
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fill_valid && !i_fill_ready |=> o_fill_valid && $stable(
      o_fill
  ))
  else $error("bzm_axi: fill beat changed before it was taken");

  // W beats against the AW lengths, in AW order
  logic [AXI_LEN_W-1:0] w_len_r      [WB_ENTRIES];
  logic [     WB_W-1:0] w_len_head_r;
  logic [     WB_W-1:0] w_len_tail_r;
  logic [AXI_LEN_W-1:0] w_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_count_r <= '0;
      w_len_head_r <= '0;
      w_len_tail_r <= '0;
    end else begin
      if (i_aw_req_valid && o_aw_req_ready) begin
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

  a_w_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_accept |-> o_wlast == (w_count_r == w_len_r[w_len_head_r]))
  else $error("bzm_axi: W beat count differs from AWLEN+1");
`endif

endmodule
