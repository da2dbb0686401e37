// Miss-handling side of one L2 slice: request and response ports, APB registers and an AXI4 master.
module bzm_top
  import bzm_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // REQUEST PORT
  input  logic                   i_req_valid,
  output logic                   o_req_ready,
  input  logic [2:0]             i_req_op,
  input  logic [1:0]             i_req_scope,
  input  logic [ADDR_W-1:0]      i_req_addr,
  input  logic [MASK_W-1:0]      i_req_mask,
  input  logic [CHUNK_BITS-1:0]  i_req_data,
  input  logic [REQ_ID_W-1:0]    i_req_id,
  input  logic [TXN_TAG_W-1:0]   i_req_tag,

  // RESPONSE PORT
  output logic                   o_rsp_valid,
  input  logic                   i_rsp_ready,
  output logic [1:0]             o_rsp_op,
  output logic [REQ_ID_W-1:0]    o_rsp_id,
  output logic [TXN_TAG_W-1:0]   o_rsp_tag,
  output logic [CHUNK_BITS-1:0]  o_rsp_data,
  output logic                   o_rsp_error,

  // APB
  input  logic                   i_psel,
  input  logic                   i_penable,
  input  logic                   i_pwrite,
  input  logic [APB_ADDR_W-1:0]  i_paddr,
  input  logic [APB_DATA_W-1:0]  i_pwdata,
  output logic [APB_DATA_W-1:0]  o_prdata,
  output logic                   o_pready,
  output logic                   o_pslverr,
  output logic                   o_irq,

  // AXI WRITE ADDRESS
  output logic                   o_awvalid,
  input  logic                   i_awready,
  output logic [AXI_ID_W-1:0]    o_awid,
  output logic [ADDR_W-1:0]      o_awaddr,
  output logic [AXI_LEN_W-1:0]   o_awlen,
  output logic [2:0]             o_awsize,
  output logic [1:0]             o_awburst,
  output logic [3:0]             o_awcache,
  output logic [2:0]             o_awprot,
  output logic [AXI_USER_W-1:0]  o_awuser,

  // AXI WRITE DATA
  output logic                   o_wvalid,
  input  logic                   i_wready,
  output logic [AXI_DATA_W-1:0]  o_wdata,
  output logic [AXI_STRB_W-1:0]  o_wstrb,
  output logic                   o_wlast,

  // AXI WRITE RESPONSE
  input  logic                   i_bvalid,
  output logic                   o_bready,
  input  logic [AXI_ID_W-1:0]    i_bid,
  input  logic [1:0]             i_bresp,

  // AXI READ ADDRESS
  output logic                   o_arvalid,
  input  logic                   i_arready,
  output logic [AXI_ID_W-1:0]    o_arid,
  output logic [ADDR_W-1:0]      o_araddr,
  output logic [AXI_LEN_W-1:0]   o_arlen,
  output logic [2:0]             o_arsize,
  output logic [1:0]             o_arburst,
  output logic [3:0]             o_arcache,
  output logic [2:0]             o_arprot,
  output logic [AXI_USER_W-1:0]  o_aruser,

  // AXI READ DATA
  input  logic                   i_rvalid,
  output logic                   o_rready,
  input  logic [AXI_ID_W-1:0]    i_rid,
  input  logic [AXI_DATA_W-1:0]  i_rdata,
  input  logic [1:0]             i_rresp,
  input  logic                   i_rlast
);

  // REGISTERS
  region_t [REGIONS-1:0]   regions;
  policy_e                 default_policy;
  merge_mode_e             merge_mode;
  logic [PERIOD_W-1:0]     fair_period;
  logic                    fwt_clear;
  events_t                 events;

  // FRONT END AND DATA
  logic                    wdb_wr_valid;
  wdb_write_t              wdb_wr;
  logic                    wdb_free_valid;
  logic [WDB_W-1:0]        wdb_free_idx;
  logic                    dcmd_valid;
  dcmd_t                   dcmd;
  logic [DCMD_ROOM_W-1:0]  dcmd_room;

  // LOOKUP OF THE NEXT T2 OCCUPANT
  lookup_t                 lookup;

  // PIPELINE AND MSHR FILE
  mshr_lookup_t            mshr_t2;
  logic [ENTRY_CNT_W-1:0]  mshr_free_count;
  logic [ENTRY_W-1:0]      mshr_free_entry;
  logic [TARGET_CNT_W-1:0] target_free_count;
  logic                    mshr_alloc_valid;
  mshr_alloc_t             mshr_alloc;
  logic                    mshr_merge_valid;
  mshr_merge_t             mshr_merge;
  logic                    tag_fill_valid;
  tag_fill_t               tag_fill;

  // PIPELINE AND REPLAY QUEUE
  logic                    replay_valid;
  replay_t                 replay;
  logic                    replay_ready;
  logic [RQ_CNT_W-1:0]     rq_free;
  logic                    t2_order_block;
  rq_update_t              rq_update;
  logic                    alloc_grant;
  logic                    entry_waiters;
  logic                    alloc_evt_valid;
  logic [GROUP_W-1:0]      alloc_evt_group;
  logic                    alloc_evt_reserved;
  logic                    resv_drop;

  // PIPELINE AND FENCE ENGINE
  logic                    wr_accept_valid;
  logic [REQ_ID_W-1:0]     wr_accept_id;
  logic                    rel_accept_valid;
  logic [REQ_ID_W-1:0]     rel_accept_id;
  colour_t [REQUESTERS-1:0] colours;
  logic [REQUESTERS-1:0]   rel_room;
  logic                    t2_fence_valid;
  fence_req_t              t2_fence;
  fence_result_t           t2_fence_result;
  logic                    wr_done_t2_valid;
  write_done_t             wr_done_t2;
  logic [EPOCH_W-1:0]      epoch;
  logic                    scrub_ok;

  // FENCE ENGINE AND MSHR FILE
  fence_mark_t             fence_close;
  fence_mark_t             fence_mark;
  logic                    fill_done_valid;
  fill_done_t              fill_done;

  // FENCE ENGINE AND REPLAY QUEUE
  logic [REQUESTERS-1:0]   rel_pending;
  logic                    fence_slot_free;
  logic [             2:0] fence_ack_free;
  logic [             2:0] unfilled_zero;  // per scope, no unfilled entry of it or wider

  // FENCE ACKNOWLEDGMENTS
  logic                    fence_rsp_valid;
  rsp_head_t               fence_rsp;
  logic                    fence_rsp_ready;
  logic                    answer_valid;  // fence acknowledgment or drop answer
  rsp_head_t               answer;
  logic                    answer_ready;
  logic                    drop_rsp_valid;
  rsp_head_t               drop_rsp;
  logic                    drop_rsp_ready;
  logic                    drop_done_valid;
  write_done_t             drop_done;

  // PIPELINE AND WRITE BUFFER
  logic                    t2_fwt_hit;
  logic [WB_CNT_W-1:0]     wb_free_count;
  logic [WB_W-1:0]         wb_free_idx;
  logic                    wb_alloc_valid;
  wb_alloc_t               wb_alloc;

  // DATA AND WRITE BUFFER
  logic                    wbd_wr_valid;
  wb_data_write_t          wbd_wr;
  logic                    wb_capture_valid;
  logic [WB_W-1:0]         wb_capture_idx;

  // READ ISSUE AND FILL
  logic                    ar_req_valid;
  ar_req_t                 ar_req;
  logic                    ar_req_ready;
  logic                    fill_valid;
  fill_beat_t              fill;
  logic                    fill_ready;
  fill_info_t              fill_info;
  logic                    walk_valid;
  walk_t                   walk;
  logic                    walk_ready;
  logic                    entry_freed_valid;
  logic [ENTRY_W-1:0]      entry_freed;

  // WRITE BUFFER AND AXI MASTER
  logic                    aw_req_valid;
  logic [WB_W-1:0]         aw_req_idx;
  logic                    aw_req_ready;
  logic                    wbd_rd_en;
  logic [WB_W-1:0]         wbd_rd_idx;
  logic [SECTOR_W-1:0]     wbd_rd_sector;
  logic [SECTOR_BITS-1:0]  wbd_rd_data;
  logic [SECTOR_BYTES-1:0] wbd_rd_strobe;
  logic [LINE_W-1:0]       wb_line;
  logic [SECTOR_W-1:0]     wb_first;
  logic [SECTOR_W-1:0]     wb_last;
  scope_e                  wb_scope;
  logic                    b_valid;
  logic [WB_W-1:0]         b_idx;
  logic                    b_error;
  logic [LINE_W-1:0]       ar_check_line;
  logic                    ar_hit;
  logic                    wb_fresh_valid;
  logic [LINE_W-1:0]       wb_fresh_line;
  logic [LINE_W-1:0]       park_check_line;
  logic [SECTORS-1:0]      park_check_sectors;
  logic                    park_check_split;
  logic                    park_block;
  logic                    park_fwd;
  logic [WB_W-1:0]         park_fwd_idx;
  logic [SECTORS-1:0]      park_fwd_sectors;
  logic                    park_fwd_part;
  logic                    wb_pin_valid;
  logic [WB_W-1:0]         wb_pin_idx;
  logic                    ar_fwt_hit;
  logic                    wr_fail_valid;
  logic [LINE_W-1:0]       wr_fail_line;
  logic                    fill_failed_write;
  logic                    wr_done_b_valid;
  write_done_t             wr_done_b;

  // EVENT BITS
  logic                    evt_merge;
  logic                    evt_poison_drop;
  logic                    evt_rd_beat;
  logic                    evt_wr_beat;
  logic                    evt_wr_error;
  logic                    evt_fwt_full;
  logic [FWT_CNT_W-1:0]    fwt_count;

  // CLEAN WALK
  logic                    region_commit;
  logic [REGION_W-1:0]     region_commit_index;
  logic                    clean_busy;

  bzm_csr u_csr (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_psel           (i_psel),
    .i_penable        (i_penable),
    .i_pwrite         (i_pwrite),
    .i_paddr          (i_paddr),
    .i_pwdata         (i_pwdata),
    .o_prdata         (o_prdata),
    .o_pready         (o_pready),
    .o_pslverr        (o_pslverr),
    .o_irq            (o_irq),
    .o_regions        (regions),
    .o_default_policy (default_policy),
    .o_merge_mode     (merge_mode),
    .o_fair_period    (fair_period),
    .o_fwt_clear      (fwt_clear),
    .i_fwt_count      (fwt_count),
    .i_events         (events),
    .o_region_commit  (region_commit),
    .o_region_commit_index(region_commit_index),
    .i_clean_busy     (clean_busy)
  );

  bzm_req u_req (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_req_valid          (i_req_valid),
    .o_req_ready          (o_req_ready),
    .i_req_op             (i_req_op),
    .i_req_scope          (i_req_scope),
    .i_req_addr           (i_req_addr),
    .i_req_mask           (i_req_mask),
    .i_req_data           (i_req_data),
    .i_req_id             (i_req_id),
    .i_req_tag            (i_req_tag),
    .i_regions            (regions),
    .i_default_policy     (default_policy),
    .i_merge_mode         (merge_mode),
    .o_wdb_wr_valid       (wdb_wr_valid),
    .o_wdb_wr             (wdb_wr),
    .i_wdb_free_valid     (wdb_free_valid),
    .i_wdb_free_idx       (wdb_free_idx),
    .o_dcmd_valid         (dcmd_valid),
    .o_dcmd               (dcmd),
    .i_dcmd_room          (dcmd_room),
    .o_lookup             (lookup),
    .i_mshr_t2            (mshr_t2),
    .i_mshr_free_count    (mshr_free_count),
    .i_mshr_free_entry    (mshr_free_entry),
    .i_target_free_count  (target_free_count),
    .o_mshr_alloc_valid   (mshr_alloc_valid),
    .o_mshr_alloc         (mshr_alloc),
    .o_mshr_merge_valid   (mshr_merge_valid),
    .o_mshr_merge         (mshr_merge),
    .i_tag_fill_valid     (tag_fill_valid),
    .i_tag_fill           (tag_fill),
    .i_replay_valid       (replay_valid),
    .i_replay             (replay),
    .o_replay_ready       (replay_ready),
    .i_rq_free            (rq_free),
    .i_t2_order_block     (t2_order_block),
    .o_rq_update          (rq_update),
    .i_alloc_grant        (alloc_grant),
    .i_entry_waiters      (entry_waiters),
    .o_alloc_evt_valid    (alloc_evt_valid),
    .o_alloc_evt_group    (alloc_evt_group),
    .o_alloc_evt_reserved (alloc_evt_reserved),
    .o_resv_drop          (resv_drop),
    .o_wr_accept_valid    (wr_accept_valid),
    .o_wr_accept_id       (wr_accept_id),
    .o_rel_accept_valid   (rel_accept_valid),
    .o_rel_accept_id      (rel_accept_id),
    .i_colours            (colours),
    .i_rel_room           (rel_room),
    .i_ack_free           (fence_ack_free),
    .i_unfilled_zero      (unfilled_zero),
    .o_t2_fence_valid     (t2_fence_valid),
    .o_t2_fence           (t2_fence),
    .i_t2_fence_result    (t2_fence_result),
    .o_wr_done_valid      (wr_done_t2_valid),
    .o_wr_done            (wr_done_t2),
    .i_epoch              (epoch),
    .o_scrub_ok           (scrub_ok),
    .i_region_commit      (region_commit),
    .i_region_commit_index(region_commit_index),
    .o_clean_busy         (clean_busy),
    .i_freed_valid        (entry_freed_valid),
    .i_freed              (entry_freed),
    .i_b_valid            (b_valid),
    .i_b_idx              (b_idx),
    .i_t2_fwt_hit         (t2_fwt_hit),
    .i_wb_free_count      (wb_free_count),
    .i_wb_free_idx        (wb_free_idx),
    .o_wb_alloc_valid     (wb_alloc_valid),
    .o_wb_alloc           (wb_alloc),
    .o_evt_merge          (evt_merge),
    .o_evt_poison_drop    (evt_poison_drop)
  );

  bzm_mshr u_mshr (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_lookup             (lookup),
    .o_t2                 (mshr_t2),
    .o_free_count         (mshr_free_count),
    .o_free_entry         (mshr_free_entry),
    .o_target_free_count  (target_free_count),
    .i_alloc_valid        (mshr_alloc_valid),
    .i_alloc              (mshr_alloc),
    .i_merge_valid        (mshr_merge_valid),
    .i_merge              (mshr_merge),
    .i_close              (fence_close),
    .i_mark               (fence_mark),
    .o_ar_valid           (ar_req_valid),
    .o_ar                 (ar_req),
    .i_ar_ready           (ar_req_ready),
    .i_fill_valid         (fill_valid),
    .i_fill               (fill),
    .i_fill_ready         (fill_ready),
    .o_fill_info          (fill_info),
    .o_tag_fill_valid     (tag_fill_valid),
    .o_tag_fill           (tag_fill),
    .o_fill_done_valid    (fill_done_valid),
    .o_fill_done          (fill_done),
    .o_walk_valid         (walk_valid),
    .o_walk               (walk),
    .i_walk_ready         (walk_ready),
    .o_freed_valid        (entry_freed_valid),
    .o_freed              (entry_freed)
  );

  bzm_scope u_scope (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_wr_accept_valid   (wr_accept_valid),
    .i_wr_accept_id      (wr_accept_id),
    .i_rel_accept_valid  (rel_accept_valid),
    .i_rel_accept_id     (rel_accept_id),
    .o_colours           (colours),
    .o_rel_room          (rel_room),
    .i_wr_done_t2_valid  (wr_done_t2_valid),
    .i_wr_done_t2        (wr_done_t2),
    .i_wr_done_b_valid   (wr_done_b_valid),
    .i_wr_done_b         (wr_done_b),
    .i_wr_done_drop_valid(drop_done_valid),
    .i_wr_done_drop      (drop_done),
    .i_t2_fence_valid    (t2_fence_valid),
    .i_t2_fence          (t2_fence),
    .o_t2_fence_result   (t2_fence_result),
    .i_alloc_valid       (mshr_alloc_valid),
    .i_alloc_scope       (mshr_alloc.scope),
    .i_fill_done_valid   (fill_done_valid),
    .i_fill_done         (fill_done),
    .o_close             (fence_close),
    .o_mark              (fence_mark),
    .o_epoch             (epoch),
    .i_scrub_ok          (scrub_ok),
    .o_rel_pending       (rel_pending),
    .o_slot_free         (fence_slot_free),
    .o_ack_free          (fence_ack_free),
    .o_unfilled_zero     (unfilled_zero),
    .o_rsp_valid         (fence_rsp_valid),
    .o_rsp               (fence_rsp),
    .i_rsp_ready         (fence_rsp_ready),
    // The stall counter takes acquires at the ports, so the engine's own count is left open.
    /* verilator lint_off PINCONNECTEMPTY */
    .o_acq_waiting       ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  bzm_fair u_fair (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_fair_period      (fair_period),
    .i_lookup           (lookup),
    .o_t2_order_block   (t2_order_block),
    .i_update           (rq_update),
    .o_replay_valid     (replay_valid),
    .o_replay           (replay),
    .i_replay_ready     (replay_ready),
    .o_free             (rq_free),
    .i_mshr_free_count  (mshr_free_count),
    .i_target_free_count(target_free_count),
    .i_freed_valid      (entry_freed_valid),
    .i_freed            (entry_freed),
    .i_wb_free_count    (wb_free_count),
    .i_fence_slot_free  (fence_slot_free),
    .i_rel_pending      (rel_pending),
    .i_scrub_ok         (scrub_ok),
    .o_alloc_grant      (alloc_grant),
    .o_entry_waiters    (entry_waiters),
    .i_alloc_valid      (alloc_evt_valid),
    .i_alloc_group      (alloc_evt_group),
    .i_alloc_reserved   (alloc_evt_reserved),
    .i_resv_drop        (resv_drop)
  );

  bzm_data u_data (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_wdb_wr_valid     (wdb_wr_valid),
    .i_wdb_wr           (wdb_wr),
    .o_wdb_free_valid   (wdb_free_valid),
    .o_wdb_free_idx     (wdb_free_idx),
    .i_dcmd_valid       (dcmd_valid),
    .i_dcmd             (dcmd),
    .o_dcmd_room        (dcmd_room),
    .i_fill_valid       (fill_valid),
    .i_fill             (fill),
    .o_fill_ready       (fill_ready),
    .i_fill_info        (fill_info),
    .i_walk_valid       (walk_valid),
    .i_walk             (walk),
    .o_walk_ready       (walk_ready),
    .o_wbd_wr_valid     (wbd_wr_valid),
    .o_wbd_wr           (wbd_wr),
    .o_wb_capture_valid (wb_capture_valid),
    .o_wb_capture_idx   (wb_capture_idx),
    .i_fence_rsp_valid  (answer_valid),
    .i_fence_rsp        (answer),
    .o_fence_rsp_ready  (answer_ready),
    .o_rsp_valid        (o_rsp_valid),
    .i_rsp_ready        (i_rsp_ready),
    .o_rsp_op           (o_rsp_op),
    .o_rsp_id           (o_rsp_id),
    .o_rsp_tag          (o_rsp_tag),
    .o_rsp_data         (o_rsp_data),
    .o_rsp_error        (o_rsp_error)
  );

  // ANSWERS BESIDE THE RESPONSE QUEUE
  assign answer_valid    = fence_rsp_valid || drop_rsp_valid;
  assign answer          = fence_rsp_valid ? fence_rsp : drop_rsp;
  assign fence_rsp_ready = answer_ready;
  assign drop_rsp_ready  = answer_ready && !fence_rsp_valid;

  bzm_wb u_wb (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_lookup           (lookup),
    .o_t2_fwt_hit       (t2_fwt_hit),
    .i_fwt_clear        (fwt_clear),
    .o_free_count       (wb_free_count),
    .o_free_idx         (wb_free_idx),
    .i_alloc_valid      (wb_alloc_valid),
    .i_alloc            (wb_alloc),
    .i_wbd_wr_valid     (wbd_wr_valid),
    .i_wbd_wr           (wbd_wr),
    .i_capture_valid    (wb_capture_valid),
    .i_capture_idx      (wb_capture_idx),
    .o_aw_req_valid     (aw_req_valid),
    .o_aw_req_idx       (aw_req_idx),
    .o_aw_line          (wb_line),
    .o_aw_first         (wb_first),
    .o_aw_last          (wb_last),
    .o_aw_scope         (wb_scope),
    .i_aw_req_ready     (aw_req_ready),
    .i_rd_en            (wbd_rd_en),
    .i_rd_idx           (wbd_rd_idx),
    .i_rd_sector        (wbd_rd_sector),
    .o_rd_data          (wbd_rd_data),
    .o_rd_strobe        (wbd_rd_strobe),
    .i_b_valid          (b_valid),
    .i_b_idx            (b_idx),
    .i_b_error          (b_error),
    .i_ar_line          (ar_check_line),
    .o_ar_hit           (ar_hit),
    .o_ar_fwt_hit       (ar_fwt_hit),
    .o_fresh_valid      (wb_fresh_valid),
    .o_fresh_line       (wb_fresh_line),
    .i_park_line        (park_check_line),
    .i_park_sectors     (park_check_sectors),
    .i_park_split       (park_check_split),
    .o_park_block       (park_block),
    .o_park_fwd         (park_fwd),
    .o_park_fwd_idx     (park_fwd_idx),
    .o_park_fwd_sectors (park_fwd_sectors),
    .o_park_fwd_part    (park_fwd_part),
    .i_pin_valid        (wb_pin_valid),
    .i_pin_idx          (wb_pin_idx),
    .o_wr_done_valid    (wr_done_b_valid),
    .o_wr_done          (wr_done_b),
    .o_drop_rsp_valid   (drop_rsp_valid),
    .o_drop_rsp         (drop_rsp),
    .i_drop_rsp_ready   (drop_rsp_ready),
    .o_drop_done_valid  (drop_done_valid),
    .o_drop_done        (drop_done),
    .o_wr_fail_valid    (wr_fail_valid),
    .o_wr_fail_line     (wr_fail_line),
    .o_evt_wr_error     (evt_wr_error),
    .o_evt_fwt_full     (evt_fwt_full),
    .o_fwt_count        (fwt_count)
  );

  bzm_axi u_axi (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_ar_valid       (ar_req_valid),
    .i_ar             (ar_req),
    .o_ar_ready       (ar_req_ready),
    .o_ar_check_line  (ar_check_line),
    .i_ar_hit         (ar_hit),
    .i_ar_fwt_hit     (ar_fwt_hit),
    .i_fresh_valid    (wb_fresh_valid),
    .i_fresh_line     (wb_fresh_line),
    .i_wr_fail_valid  (wr_fail_valid),
    .i_wr_fail_line   (wr_fail_line),
    .o_park_check_line(park_check_line),
    .o_park_check_sectors(park_check_sectors),
    .o_park_check_split(park_check_split),
    .i_park_block     (park_block),
    .i_park_fwd       (park_fwd),
    .i_park_fwd_idx   (park_fwd_idx),
    .i_park_fwd_sectors(park_fwd_sectors),
    .i_park_fwd_part  (park_fwd_part),
    .o_pin_valid      (wb_pin_valid),
    .o_pin_idx        (wb_pin_idx),
    .o_fill_valid     (fill_valid),
    .o_fill           (fill),
    .i_fill_ready     (fill_ready),
    .o_fill_failed_write(fill_failed_write),
    .i_aw_req_valid   (aw_req_valid),
    .i_aw_req_idx     (aw_req_idx),
    .i_aw_line        (wb_line),
    .i_aw_first       (wb_first),
    .i_aw_last        (wb_last),
    .i_aw_scope       (wb_scope),
    .o_aw_req_ready   (aw_req_ready),
    .o_rd_en          (wbd_rd_en),
    .o_rd_idx         (wbd_rd_idx),
    .o_rd_sector      (wbd_rd_sector),
    .i_rd_data        (wbd_rd_data),
    .i_rd_strobe      (wbd_rd_strobe),
    .o_b_valid        (b_valid),
    .o_b_idx          (b_idx),
    .o_b_error        (b_error),
    .o_awvalid        (o_awvalid),
    .i_awready        (i_awready),
    .o_awid           (o_awid),
    .o_awaddr         (o_awaddr),
    .o_awlen          (o_awlen),
    .o_awsize         (o_awsize),
    .o_awburst        (o_awburst),
    .o_awcache        (o_awcache),
    .o_awprot         (o_awprot),
    .o_awuser         (o_awuser),
    .o_wvalid         (o_wvalid),
    .i_wready         (i_wready),
    .o_wdata          (o_wdata),
    .o_wstrb          (o_wstrb),
    .o_wlast          (o_wlast),
    .i_bvalid         (i_bvalid),
    .o_bready         (o_bready),
    .i_bid            (i_bid),
    .i_bresp          (i_bresp),
    .o_arvalid        (o_arvalid),
    .i_arready        (i_arready),
    .o_arid           (o_arid),
    .o_araddr         (o_araddr),
    .o_arlen          (o_arlen),
    .o_arsize         (o_arsize),
    .o_arburst        (o_arburst),
    .o_arcache        (o_arcache),
    .o_arprot         (o_arprot),
    .o_aruser         (o_aruser),
    .i_rvalid         (i_rvalid),
    .o_rready         (o_rready),
    .i_rid            (i_rid),
    .i_rdata          (i_rdata),
    .i_rresp          (i_rresp),
    .i_rlast          (i_rlast),
    .o_evt_rd_beat    (evt_rd_beat),
    .o_evt_wr_beat    (evt_wr_beat)
  );

  // EVENTS
  always_comb begin
    events             = '0;
    events.merge       = evt_merge;
    events.alloc       = alloc_evt_valid;
    events.alloc_group = alloc_evt_group;
    events.acq_accept  = i_req_valid && o_req_ready && i_req_op == OP_ACQUIRE;
    events.acq_answer  = o_rsp_valid && i_rsp_ready && o_rsp_op == RSP_ACQUIRE_ACK;
    events.rd_beat     = evt_rd_beat;
    events.wr_beat     = evt_wr_beat;
    // A fill failed by a write is counted once, as that write's error.
    events.rd_error    = fill_done_valid && fill_done.error && !fill_failed_write;
    events.wr_error    = evt_wr_error;
    events.poison_drop = evt_poison_drop;
    events.fwt_full    = evt_fwt_full;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // The fence engine's counts against the MSHR file, and AXI reads against the
  // write buffer. Each side lives in its own unit, so the checks reach in by name.
  localparam int unsigned SCOPES = 3;

  logic [ENTRY_CNT_W-1:0] unfilled[SCOPES];  // unfilled entries of scope s or wider
  logic [     FENCES-1:0] marked_unfilled;  // fence slots some unfilled entry waits on
  logic [ENTRY_CNT_W-1:0] acquire_covered;
  logic                   read_line_live;

  always_comb begin
    marked_unfilled = '0;
    for (int s = 0; s < SCOPES; s++) begin
      unfilled[s] = '0;
    end
    for (int e = 0; e < ENTRIES; e++) begin
      if (u_mshr.valid_r[e] && !u_mshr.filled_r[e]) begin
        marked_unfilled = marked_unfilled | u_mshr.wait_r[e];
        for (int s = 0; s < SCOPES; s++) begin
          unfilled[s] = unfilled[s] + ENTRY_CNT_W'(u_mshr.scope_r[e] >= scope_e'(s));
        end
      end
    end
    acquire_covered = u_scope.all_entries ? unfilled[SCOPE_DIE] : unfilled[t2_fence.scope];
    read_line_live  = 1'b0;
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (u_wb.live[k] && u_wb.sectors_r[k] != '0 && u_wb.line_r[k] == u_axi.u_read.ar_next.line
          && (!u_axi.u_read.ar_next_split
              || (u_wb.sectors_r[k] & u_axi.u_read.ar_next.fetch) != '0)) begin
        read_line_live = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < SCOPES; s++) begin : g_unfilled_check
    a_pending_unfilled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_scope.pending_r[s] == unfilled[s])
    else $error("bzm_top: fence engine counts %0d unfilled entries of scope %0d or wider, the MSHR file %0d",
                u_scope.pending_r[s], s, unfilled[s]);
  end

  a_acquire_at_t2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t2_fence_valid && t2_fence.op == OP_ACQUIRE && u_scope.take_ack |-> acquire_covered == '0)
  else $error("bzm_top: acquire of requester %0d acknowledged at T2 with %0d older entries unfilled",
              t2_fence.id, acquire_covered);

  for (genvar s = 0; s < FENCES; s++) begin : g_acquire_check
    a_acquire_after_fills :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_scope.sent_slot[s] && u_scope.slot_r[s].acquire |-> !marked_unfilled[s])
    else $error("bzm_top: acquire of fence slot %0d acknowledged while an entry it waits on is unfilled",
                s);
  end

  a_fill_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_axi.u_read.ar_load |-> !read_line_live)
  else $error("bzm_top: AXI read of line %h issued while a write of the line awaits its B",
              u_axi.u_read.ar_next.line);

  // A forward takes a captured eviction of the read's line that holds a fetched sector,
  // with no newer entry of the line live when it starts, and no other live entry of the
  // line may hold a fetched sector that the eviction does not. A drop entry without
  // sectors writes nothing, so it is no newer write here.
  logic [WB_W-1:0]    forward_idx;
  logic               forward_newer;
  logic [SECTORS-1:0] forward_rest;
  logic               forward_rest_held;

  assign forward_idx  = park_fwd_idx;
  assign forward_rest = u_axi.u_read.park_head.fetch & ~u_wb.sectors_r[forward_idx];

  always_comb begin
    forward_newer     = 1'b0;
    forward_rest_held = 1'b0;
    for (int k = 0; k < WB_ENTRIES; k++) begin
      if (u_wb.live[k] && u_wb.line_r[k] == u_axi.u_read.park_head.line) begin
        if (u_wb.check_older_r[k][forward_idx] && u_wb.sectors_r[k] != '0) begin
          forward_newer = 1'b1;
        end
        if ((u_wb.sectors_r[k] & forward_rest) != '0) begin
          forward_rest_held = 1'b1;
        end
      end
    end
  end

  a_forward_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_axi.u_read.park_to_fwd && !u_axi.u_read.park_head_fail |->
      u_wb.valid_r[forward_idx] && u_wb.evict_r[forward_idx] && u_wb.captured_r[forward_idx]
      && u_wb.line_r[forward_idx] == u_axi.u_read.park_head.line
      && (u_axi.u_read.park_head.fetch & u_wb.sectors_r[forward_idx]) != '0
      && u_axi.fwd_fetch == (u_axi.u_read.park_head.fetch & u_wb.sectors_r[forward_idx])
      && u_axi.fwd_split == (forward_rest != '0)
      && !forward_newer && !forward_rest_held)
  else $error("bzm_top: read of entry %0d forwarded from write buffer entry %0d, which is not the newest held eviction of its line or leaves a sector to a write",
              u_axi.u_read.park_head.entry, forward_idx);
`endif

endmodule
