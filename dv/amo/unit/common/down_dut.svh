  // DUT PORTS
  logic clk;
  logic rst_n;
  logic pass_valid;
  logic pass_ready;
  amo_req_t pass;
  logic [BUCKETS-1:0] bucket_block;
  logic [REQUESTERS-1:0] rel_room;
  logic fence_valid;
  logic fence_ready;
  fence_t fence;
  logic fence_done_valid;
  logic fence_done_error;
  logic err_valid;
  logic err_ready;
  rsp_t err;
  logic hold_rsp_valid;
  logic hold_rsp_ready;
  rsp_t hold_rsp;
  logic alu_rsp_valid;
  logic alu_rsp_ready;
  amo_rsp_t alu_rsp;
  logic far_rsp_valid;
  logic far_rsp_ready;
  amo_rsp_t far_rsp;
  logic fetch_valid;
  logic fetch_ready;
  fetch_t fetch;
  logic fill_valid;
  logic fill_ready;
  fill_t fill;
  logic write_valid;
  logic write_ready;
  write_t write;
  logic write_done_valid;
  write_done_t write_done;
  logic acq_clean;
  logic drop_valid;
  logic drop_ready;
  drop_t drop;
  logic drop_done_valid;
  drop_done_t drop_done;
  logic dn_req_valid;
  logic dn_req_ready;
  logic [2:0] dn_req_op;
  logic [1:0] dn_req_scope;
  logic [ADDR_W-1:0] dn_req_addr;
  logic [MASK_W-1:0] dn_req_mask;
  logic [CHUNK_BITS-1:0] dn_req_data;
  logic [REQ_ID_W-1:0] dn_req_id;
  logic [TXN_TAG_W-1:0] dn_req_tag;
  logic dn_rsp_valid;
  logic dn_rsp_ready;
  logic [1:0] dn_rsp_op;
  logic [REQ_ID_W-1:0] dn_rsp_id;
  logic [TXN_TAG_W-1:0] dn_rsp_tag;
  logic [CHUNK_BITS-1:0] dn_rsp_data;
  logic dn_rsp_error;
  logic rsp_valid;
  logic rsp_ready;
  logic [1:0] rsp_op;
  logic [REQ_ID_W-1:0] rsp_id;
  logic [TXN_TAG_W-1:0] rsp_tag;
  logic [CHUNK_BITS-1:0] rsp_data;
  logic rsp_error;

  bzm_amo_down #(
      .AMO_OWN_ID(OWN)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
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
      .o_dn_req_valid    (dn_req_valid),
      .i_dn_req_ready    (dn_req_ready),
      .o_dn_req_op       (dn_req_op),
      .o_dn_req_scope    (dn_req_scope),
      .o_dn_req_addr     (dn_req_addr),
      .o_dn_req_mask     (dn_req_mask),
      .o_dn_req_data     (dn_req_data),
      .o_dn_req_id       (dn_req_id),
      .o_dn_req_tag      (dn_req_tag),
      .i_dn_rsp_valid    (dn_rsp_valid),
      .o_dn_rsp_ready    (dn_rsp_ready),
      .i_dn_rsp_op       (dn_rsp_op),
      .i_dn_rsp_id       (dn_rsp_id),
      .i_dn_rsp_tag      (dn_rsp_tag),
      .i_dn_rsp_data     (dn_rsp_data),
      .i_dn_rsp_error    (dn_rsp_error),
      .o_rsp_valid       (rsp_valid),
      .i_rsp_ready       (rsp_ready),
      .o_rsp_op          (rsp_op),
      .o_rsp_id          (rsp_id),
      .o_rsp_tag         (rsp_tag),
      .o_rsp_data        (rsp_data),
      .o_rsp_error       (rsp_error)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;
