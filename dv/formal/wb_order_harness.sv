// Proof harness of the write buffer with the read side of the AXI master.
module wb_order_harness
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
  input logic                 i_arready
);

  // RESET
  // Held for the first cycle only, from the initial value of the harness.
  logic rst_n_r = 1'b0;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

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
  logic                    park_block;
  logic                    park_fwd;
  logic [        WB_W-1:0] park_fwd_idx;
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
    .o_park_block   (park_block),
    .o_park_fwd     (park_fwd),
    .o_park_fwd_idx (park_fwd_idx),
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
    .i_park_block        (park_block),
    .i_park_fwd          (park_fwd),
    .i_fwd_free          (i_fwd_free),
    .o_fwd_start         (fwd_start),
    .o_fwd_entry         (fwd_entry),
    .o_fwd_fetch         (fwd_fetch),
    .o_fwd_fail          (fwd_fail),
    .o_beat_valid        (beat_valid),
    .o_beat              (beat),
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

  // PROPERTY
  // A read loaded into the AR register in cycle t shows in o_arvalid at t+1, and
  // no write of its line that was live at t may remain unacknowledged then.
  logic                  ar_free_r;
  logic [WB_ENTRIES-1:0] live_at_load_r;
  logic [    LINE_W-1:0] line_at_load_r[WB_ENTRIES];
  logic                  ar_loaded;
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
    line_at_load_r <= line_r;
  end

  assign ar_loaded = ar_free_r && arvalid;
  assign ar_line   = araddr[ADDR_W-1:OFFSET_W];

  always_comb begin
    overtaken = 1'b0;
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (ar_loaded && live_at_load_r[k] && line_at_load_r[k] == ar_line) begin
        overtaken = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n_r) begin
      p_fill_after_write : assert (!overtaken);
    end
  end

  // REACHABILITY
  // A read parked behind a write of its line and later sent, and a read
  // forwarded from an eviction, with the buffer full.
  logic parked_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      parked_r <= 1'b0;
    end else if (i_ar_valid && ar_ready && ar_hit) begin
      parked_r <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n_r) begin
      c_parked_then_sent : cover (parked_r && ar_loaded && held_r == '0);
      c_forwarded_full : cover (fwd_start && !fwd_fail && held_r == '1);
    end
  end

endmodule
