  // DUT PORTS
  logic                          clk;
  logic                          rst_n;
  logic                          dec_valid;
  logic                          dec_ready;
  amo_req_t                      dec;
  buf_tag_t    [BUF_ENTRIES-1:0] buf_tags;
  logic        [BUF_ENTRIES-1:0] buf_wake;
  logic        [BUF_ENTRIES-1:0] buf_fail;
  logic                          alloc_valid;
  chunk_t                        alloc_chunk;
  logic                          alloc_wb;
  logic                          alloc_ok;
  logic        [      BUF_W-1:0] alloc_entry;
  logic                          clean_valid;
  logic        [      BUF_W-1:0] clean_entry;
  logic                          free_valid;
  logic        [      BUF_W-1:0] free_entry;
  far_tag_t    [  FAR_SLOTS-1:0] far_tags;
  logic        [  FAR_SLOTS-1:0] far_wake;
  logic        [    BUCKETS-1:0] bucket_block;
  logic                          pass_valid;
  logic                          pass_ready;
  amo_req_t                      pass;
  logic                          local_valid;
  logic                          local_ready;
  local_op_t                     local_op;
  logic                          far_valid;
  logic                          far_ready;
  far_req_t                      far_req;
  logic                          rsp_valid;
  logic                          rsp_ready;
  rsp_t                          rsp;
  logic        [ REQUESTERS-1:0] held_ids;
  logic                          evt_hold;
  logic                          evt_buf_hit;
  logic                          evt_buf_miss;

  bzm_amo_hold u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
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
      .o_rsp_valid   (rsp_valid),
      .i_rsp_ready   (rsp_ready),
      .o_rsp         (rsp),
      .o_held_ids    (held_ids),
      .o_evt_hold    (evt_hold),
      .o_evt_buf_hit (evt_buf_hit),
      .o_evt_buf_miss(evt_buf_miss)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;
