// Atomic and reduction unit in front of the slice's request and response ports.
module bzm_amo_top
  import bzm_amo_pkg::*;
#(
    parameter int unsigned AMO_OWN_ID = OWN_ID_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // UPSTREAM REQUEST
    input  logic                  i_req_valid,
    output logic                  o_req_ready,
    input  logic [           2:0] i_req_op,
    input  logic [           1:0] i_req_scope,
    input  logic [    ADDR_W-1:0] i_req_addr,
    input  logic [    MASK_W-1:0] i_req_mask,
    input  logic [CHUNK_BITS-1:0] i_req_data,
    input  logic [CHUNK_BITS-1:0] i_req_cmp,
    input  logic [           3:0] i_req_amo_op,
    input  logic [           2:0] i_req_amo_type,
    input  logic [           1:0] i_req_sem,
    input  logic [  REQ_ID_W-1:0] i_req_id,
    input  logic [ TXN_TAG_W-1:0] i_req_tag,

    // UPSTREAM RESPONSE
    output logic                  o_rsp_valid,
    input  logic                  i_rsp_ready,
    output logic [           1:0] o_rsp_op,
    output logic [  REQ_ID_W-1:0] o_rsp_id,
    output logic [ TXN_TAG_W-1:0] o_rsp_tag,
    output logic [CHUNK_BITS-1:0] o_rsp_data,
    output logic                  o_rsp_error,

    // SLICE REQUEST
    output logic                  o_dn_req_valid,
    input  logic                  i_dn_req_ready,
    output logic [           2:0] o_dn_req_op,
    output logic [           1:0] o_dn_req_scope,
    output logic [    ADDR_W-1:0] o_dn_req_addr,
    output logic [    MASK_W-1:0] o_dn_req_mask,
    output logic [CHUNK_BITS-1:0] o_dn_req_data,
    output logic [  REQ_ID_W-1:0] o_dn_req_id,
    output logic [ TXN_TAG_W-1:0] o_dn_req_tag,

    // SLICE RESPONSE
    input  logic                  i_dn_rsp_valid,
    output logic                  o_dn_rsp_ready,
    input  logic [           1:0] i_dn_rsp_op,
    input  logic [  REQ_ID_W-1:0] i_dn_rsp_id,
    input  logic [ TXN_TAG_W-1:0] i_dn_rsp_tag,
    input  logic [CHUNK_BITS-1:0] i_dn_rsp_data,
    input  logic                  i_dn_rsp_error,

    // APB
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    output logic                  o_irq,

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
    input  logic                  i_rlast
);

  // REGISTERS
  logic                                    enable;
  bzm_pkg::policy_e                        default_policy;
  bzm_pkg::region_t [bzm_pkg::REGIONS-1:0] regions;
  logic             [           AGE_W-1:0] age_limit;
  logic                                    leave_wb;
  logic                                    region_change;
  logic                                    flush_busy;
  amo_events_t                             events;

  // REQUEST STAGE AND HOLD
  logic                                    dec_valid;
  logic                                    dec_ready;
  amo_req_t                                dec;
  logic             [      REQUESTERS-1:0] held_ids;

  // REQUEST STAGE AND DOWNSTREAM
  logic                                    err_valid;
  logic                                    err_ready;
  rsp_t                                    err;
  logic                                    fence_valid;
  logic                                    fence_ready;
  fence_t                                  fence;
  logic                                    fence_done_valid;
  logic                                    fence_done_error;
  logic             [      REQUESTERS-1:0] rel_room;

  // REQUEST STAGE AND BUFFER
  logic                                    flush_valid;
  logic                                    flush_ready;
  logic                                    flush_done;

  // HOLD AND BUFFER
  buf_tag_t         [     BUF_ENTRIES-1:0] buf_tags;
  logic             [     BUF_ENTRIES-1:0] buf_wake;
  logic             [     BUF_ENTRIES-1:0] buf_fail;
  logic                                    alloc_valid;
  chunk_t                                  alloc_chunk;
  logic                                    alloc_wb;
  logic                                    alloc_ok;
  logic             [           BUF_W-1:0] alloc_entry;
  logic                                    clean_valid;
  logic             [           BUF_W-1:0] clean_entry;
  logic                                    free_valid;
  logic             [           BUF_W-1:0] free_entry;
  logic                                    local_valid;
  logic                                    local_ready;
  local_op_t                               local_op;

  // HOLD AND FAR ENGINE
  far_tag_t         [       FAR_SLOTS-1:0] far_tags;
  logic             [       FAR_SLOTS-1:0] far_wake;
  logic                                    far_valid;
  logic                                    far_ready;
  far_req_t                                far_req;
  logic             [      REQUESTERS-1:0] far_busy_ids;

  // HOLD AND DOWNSTREAM
  logic                                    pass_valid;
  logic                                    pass_ready;
  amo_req_t                                pass;
  logic             [         BUCKETS-1:0] bucket_block;
  logic                                    hold_rsp_valid;
  logic                                    hold_rsp_ready;
  rsp_t                                    hold_rsp;

  // BUFFER AND ALU
  logic                                    alu_valid;
  logic                                    alu_ready;
  alu_op_t                                 alu_op;
  logic                                    alu_wr_valid;
  alu_write_t                              alu_wr;

  // BUFFER AND DOWNSTREAM
  logic                                    fetch_valid;
  logic                                    fetch_ready;
  fetch_t                                  fetch;
  logic                                    fill_valid;
  logic                                    fill_ready;
  fill_t                                   fill;
  logic                                    write_valid;
  logic                                    write_ready;
  write_t                                  write;
  logic                                    write_done_valid;
  write_done_t                             write_done;
  logic                                    acq_clean;

  // BUFFER AND FAR ENGINE
  logic                                    evict_valid;
  logic                                    evict_ready;
  logic             [           BUF_W-1:0] evict_entry;
  logic                                    evict_done_valid;
  logic             [           BUF_W-1:0] evict_done_entry;

  // FAR ENGINE AND DOWNSTREAM
  logic                                    drop_valid;
  logic                                    drop_ready;
  drop_t                                   drop;
  logic                                    drop_done_valid;
  drop_done_t                              drop_done;
  logic                                    far_rsp_valid;
  logic                                    far_rsp_ready;
  amo_rsp_t                                far_rsp;

  // ALU AND DOWNSTREAM
  logic                                    alu_rsp_valid;
  logic                                    alu_rsp_ready;
  amo_rsp_t                                alu_rsp;

  // EVENTS
  logic                                    evt_refused;
  logic                                    evt_reduce;
  logic                                    evt_rel_error;
  logic                                    evt_hold;
  logic                                    evt_buf_hit;
  logic                                    evt_buf_miss;
  logic                                    evt_local;
  logic                                    evt_fetch_error;
  logic                                    evt_far;
  logic             [       FAR_CNT_W-1:0] evt_pending;
  logic             [       FAR_ERR_W-1:0] evt_far_error;
  logic                                    evt_drop_error;

  always_comb begin
    events               = '0;
    events.local_atomic  = evt_local;
    events.far_atomic    = evt_far;
    events.reduce        = evt_reduce;
    events.buf_hit       = evt_buf_hit;
    events.buf_miss      = evt_buf_miss;
    events.hold_cycle    = evt_hold;
    events.far_pending   = evt_pending;
    events.refused       = evt_refused;
    events.fetch_error   = evt_fetch_error;
    events.far_error     = evt_far_error;
    events.release_error = evt_rel_error;
    events.drop_error    = evt_drop_error;
  end

  // REQUEST STAGE
  bzm_amo_in #(
      .AMO_OWN_ID(AMO_OWN_ID)
  ) u_in (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_valid       (i_req_valid),
      .o_req_ready       (o_req_ready),
      .i_req_op          (i_req_op),
      .i_req_scope       (i_req_scope),
      .i_req_addr        (i_req_addr),
      .i_req_mask        (i_req_mask),
      .i_req_data        (i_req_data),
      .i_req_cmp         (i_req_cmp),
      .i_req_amo_op      (i_req_amo_op),
      .i_req_amo_type    (i_req_amo_type),
      .i_req_sem         (i_req_sem),
      .i_req_id          (i_req_id),
      .i_req_tag         (i_req_tag),
      .i_enable          (enable),
      .i_regions         (regions),
      .i_default_policy  (default_policy),
      .o_dec_valid       (dec_valid),
      .i_dec_ready       (dec_ready),
      .o_dec             (dec),
      .o_err_valid       (err_valid),
      .i_err_ready       (err_ready),
      .o_err             (err),
      .o_fence_valid     (fence_valid),
      .i_fence_ready     (fence_ready),
      .o_fence           (fence),
      .i_fence_done_valid(fence_done_valid),
      .i_fence_done_error(fence_done_error),
      .o_flush_valid     (flush_valid),
      .i_flush_ready     (flush_ready),
      .i_flush_done      (flush_done),
      .i_held_ids        (held_ids),
      .i_far_busy_ids    (far_busy_ids),
      .i_rel_room        (rel_room),
      .o_evt_refused     (evt_refused),
      .o_evt_reduce      (evt_reduce),
      .o_evt_rel_error   (evt_rel_error)
  );

  // CONFLICT CHECK AND HOLD QUEUE
  bzm_amo_hold u_hold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dec_valid   (dec_valid),
      .o_dec_ready   (dec_ready),
      .i_dec         (dec),
      .i_buf_tags    (buf_tags),
      .i_buf_wake    (buf_wake),
      .i_buf_fail    (buf_fail),
      .o_alloc_valid (alloc_valid),
      .o_alloc_chunk (alloc_chunk),
      .o_alloc_wb    (alloc_wb),
      .i_alloc_ok    (alloc_ok),
      .i_alloc_entry (alloc_entry),
      .o_clean_valid (clean_valid),
      .o_clean_entry (clean_entry),
      .o_free_valid  (free_valid),
      .o_free_entry  (free_entry),
      .i_far_tags    (far_tags),
      .i_far_wake    (far_wake),
      .i_bucket_block(bucket_block),
      .o_pass_valid  (pass_valid),
      .i_pass_ready  (pass_ready),
      .o_pass        (pass),
      .o_local_valid (local_valid),
      .i_local_ready (local_ready),
      .o_local       (local_op),
      .o_far_valid   (far_valid),
      .i_far_ready   (far_ready),
      .o_far         (far_req),
      .o_rsp_valid   (hold_rsp_valid),
      .i_rsp_ready   (hold_rsp_ready),
      .o_rsp         (hold_rsp),
      .o_held_ids    (held_ids),
      .o_evt_hold    (evt_hold),
      .o_evt_buf_hit (evt_buf_hit),
      .o_evt_buf_miss(evt_buf_miss)
  );

  // CHUNK BUFFER
  bzm_amo_buf u_buf (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_op_valid        (local_valid),
      .o_op_ready        (local_ready),
      .i_op              (local_op),
      .o_tags            (buf_tags),
      .o_wake            (buf_wake),
      .o_fail            (buf_fail),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_chunk     (alloc_chunk),
      .i_alloc_wb        (alloc_wb),
      .o_alloc_ok        (alloc_ok),
      .o_alloc_entry     (alloc_entry),
      .i_clean_valid     (clean_valid),
      .i_clean_entry     (clean_entry),
      .i_free_valid      (free_valid),
      .i_free_entry      (free_entry),
      .o_alu_valid       (alu_valid),
      .i_alu_ready       (alu_ready),
      .o_alu             (alu_op),
      .i_alu_wr_valid    (alu_wr_valid),
      .i_alu_wr          (alu_wr),
      .o_fetch_valid     (fetch_valid),
      .i_fetch_ready     (fetch_ready),
      .o_fetch           (fetch),
      .i_fill_valid      (fill_valid),
      .o_fill_ready      (fill_ready),
      .i_fill            (fill),
      .o_write_valid     (write_valid),
      .i_write_ready     (write_ready),
      .o_write           (write),
      .i_write_done_valid(write_done_valid),
      .i_write_done      (write_done),
      .i_evict_valid     (evict_valid),
      .o_evict_ready     (evict_ready),
      .i_evict_entry     (evict_entry),
      .o_evict_done_valid(evict_done_valid),
      .o_evict_done_entry(evict_done_entry),
      .i_flush_valid     (flush_valid),
      .o_flush_ready     (flush_ready),
      .o_flush_done      (flush_done),
      .i_acq_clean       (acq_clean),
      .i_age_limit       (age_limit),
      .i_leave_wb        (leave_wb),
      .i_region_change   (region_change),
      .o_flush_busy      (flush_busy),
      .o_evt_local       (evt_local),
      .o_evt_fetch_error (evt_fetch_error)
  );

  // LANE ALU
  bzm_amo_alu u_alu (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (alu_valid),
      .o_ready    (alu_ready),
      .i_op       (alu_op),
      .o_wr_valid (alu_wr_valid),
      .o_wr       (alu_wr),
      .o_rsp_valid(alu_rsp_valid),
      .i_rsp_ready(alu_rsp_ready),
      .o_rsp      (alu_rsp)
  );

  // FAR ENGINE
  bzm_amo_far u_far (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_req_valid       (far_valid),
      .o_req_ready       (far_ready),
      .i_req             (far_req),
      .o_tags            (far_tags),
      .o_wake            (far_wake),
      .o_busy_ids        (far_busy_ids),
      .o_evict_valid     (evict_valid),
      .i_evict_ready     (evict_ready),
      .o_evict_entry     (evict_entry),
      .i_evict_done_valid(evict_done_valid),
      .i_evict_done_entry(evict_done_entry),
      .o_drop_valid      (drop_valid),
      .i_drop_ready      (drop_ready),
      .o_drop            (drop),
      .i_drop_done_valid (drop_done_valid),
      .i_drop_done       (drop_done),
      .o_rsp_valid       (far_rsp_valid),
      .i_rsp_ready       (far_rsp_ready),
      .o_rsp             (far_rsp),
      .o_awvalid         (o_awvalid),
      .i_awready         (i_awready),
      .o_awid            (o_awid),
      .o_awaddr          (o_awaddr),
      .o_awlen           (o_awlen),
      .o_awsize          (o_awsize),
      .o_awburst         (o_awburst),
      .o_awcache         (o_awcache),
      .o_awprot          (o_awprot),
      .o_awatop          (o_awatop),
      .o_awuser          (o_awuser),
      .o_wvalid          (o_wvalid),
      .i_wready          (i_wready),
      .o_wdata           (o_wdata),
      .o_wstrb           (o_wstrb),
      .o_wlast           (o_wlast),
      .i_bvalid          (i_bvalid),
      .o_bready          (o_bready),
      .i_bid             (i_bid),
      .i_bresp           (i_bresp),
      .i_rvalid          (i_rvalid),
      .o_rready          (o_rready),
      .i_rid             (i_rid),
      .i_rdata           (i_rdata),
      .i_rresp           (i_rresp),
      .i_rlast           (i_rlast),
      .o_evt_far         (evt_far),
      .o_evt_pending     (evt_pending),
      .o_evt_far_error   (evt_far_error),
      .o_evt_drop_error  (evt_drop_error)
  );

  // SLICE PORT AND RESPONSES
  bzm_amo_down #(
      .AMO_OWN_ID(AMO_OWN_ID)
  ) u_down (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pass_valid      (pass_valid),
      .o_pass_ready      (pass_ready),
      .i_pass            (pass),
      .o_bucket_block    (bucket_block),
      .o_rel_room        (rel_room),
      .i_fence_valid     (fence_valid),
      .o_fence_ready     (fence_ready),
      .i_fence           (fence),
      .o_fence_done_valid(fence_done_valid),
      .o_fence_done_error(fence_done_error),
      .i_err_valid       (err_valid),
      .o_err_ready       (err_ready),
      .i_err             (err),
      .i_hold_rsp_valid  (hold_rsp_valid),
      .o_hold_rsp_ready  (hold_rsp_ready),
      .i_hold_rsp        (hold_rsp),
      .i_alu_rsp_valid   (alu_rsp_valid),
      .o_alu_rsp_ready   (alu_rsp_ready),
      .i_alu_rsp         (alu_rsp),
      .i_far_rsp_valid   (far_rsp_valid),
      .o_far_rsp_ready   (far_rsp_ready),
      .i_far_rsp         (far_rsp),
      .i_fetch_valid     (fetch_valid),
      .o_fetch_ready     (fetch_ready),
      .i_fetch           (fetch),
      .o_fill_valid      (fill_valid),
      .i_fill_ready      (fill_ready),
      .o_fill            (fill),
      .i_write_valid     (write_valid),
      .o_write_ready     (write_ready),
      .i_write           (write),
      .o_write_done_valid(write_done_valid),
      .o_write_done      (write_done),
      .o_acq_clean       (acq_clean),
      .i_drop_valid      (drop_valid),
      .o_drop_ready      (drop_ready),
      .i_drop            (drop),
      .o_drop_done_valid (drop_done_valid),
      .o_drop_done       (drop_done),
      .o_dn_req_valid    (o_dn_req_valid),
      .i_dn_req_ready    (i_dn_req_ready),
      .o_dn_req_op       (o_dn_req_op),
      .o_dn_req_scope    (o_dn_req_scope),
      .o_dn_req_addr     (o_dn_req_addr),
      .o_dn_req_mask     (o_dn_req_mask),
      .o_dn_req_data     (o_dn_req_data),
      .o_dn_req_id       (o_dn_req_id),
      .o_dn_req_tag      (o_dn_req_tag),
      .i_dn_rsp_valid    (i_dn_rsp_valid),
      .o_dn_rsp_ready    (o_dn_rsp_ready),
      .i_dn_rsp_op       (i_dn_rsp_op),
      .i_dn_rsp_id       (i_dn_rsp_id),
      .i_dn_rsp_tag      (i_dn_rsp_tag),
      .i_dn_rsp_data     (i_dn_rsp_data),
      .i_dn_rsp_error    (i_dn_rsp_error),
      .o_rsp_valid       (o_rsp_valid),
      .i_rsp_ready       (i_rsp_ready),
      .o_rsp_op          (o_rsp_op),
      .o_rsp_id          (o_rsp_id),
      .o_rsp_tag         (o_rsp_tag),
      .o_rsp_data        (o_rsp_data),
      .o_rsp_error       (o_rsp_error)
  );

  // REGISTERS
  bzm_amo_csr u_csr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_irq           (o_irq),
      .o_enable        (enable),
      .o_default_policy(default_policy),
      .o_regions       (regions),
      .o_age_limit     (age_limit),
      .o_leave_wb      (leave_wb),
      .o_region_change (region_change),
      .i_flush_busy    (flush_busy),
      .i_events        (events)
  );

endmodule
