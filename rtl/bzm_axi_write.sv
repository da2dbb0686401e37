// AXI4 write side: write address, the queue of W jobs and write responses.
module bzm_axi_write
  import bzm_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_aw_req_valid,
  input  logic   [      WB_W-1:0] i_aw_req_idx,
  input  logic   [    LINE_W-1:0] i_aw_line,
  input  logic   [  SECTOR_W-1:0] i_aw_first,
  input  logic   [  SECTOR_W-1:0] i_aw_last,
  input  scope_e                  i_aw_scope,
  output logic                    o_aw_req_ready,
  output logic                    o_job_valid,
  output logic   [      WB_W-1:0] o_job_idx,
  output logic   [  SECTOR_W-1:0] o_job_first,
  output logic   [  SECTOR_W-1:0] o_job_last,
  input  logic                    i_job_pop,
  output logic                    o_b_valid,
  output logic   [      WB_W-1:0] o_b_idx,
  output logic                    o_b_error,
  output logic                    o_awvalid,
  input  logic                    i_awready,
  output logic   [  AXI_ID_W-1:0] o_awid,
  output logic   [    ADDR_W-1:0] o_awaddr,
  output logic   [ AXI_LEN_W-1:0] o_awlen,
  output logic   [AXI_USER_W-1:0] o_awuser,
  input  logic                    i_bvalid,
  output logic                    o_bready,
  input  logic   [  AXI_ID_W-1:0] i_bid,
  input  logic   [           1:0] i_bresp
);

  localparam int unsigned WQ_ENTRIES = WB_ENTRIES;

  typedef struct packed {
    logic [WB_W-1:0]     idx;
    logic [SECTOR_W-1:0] first;
    logic [SECTOR_W-1:0] last;
  } w_job_t;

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
      awaddr_r <= {i_aw_line, i_aw_first, 5'd0};
      awlen_r  <= AXI_LEN_W'(i_aw_last - i_aw_first);
      awuser_r <= AXI_USER_W'(i_aw_scope);
    end
  end

  assign o_awvalid = awvalid_r;
  assign o_awid    = awid_r;
  assign o_awaddr  = awaddr_r;
  assign o_awlen   = awlen_r;
  assign o_awuser  = awuser_r;

  // W JOBS
  // W beats may lead their AW, so the job is queued when the AW is loaded.
  assign wq_push = aw_load;
  assign wq_pop  = i_job_pop;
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

  assign o_job_valid = wq_count_r != '0;
  assign o_job_idx   = wq_head.idx;
  assign o_job_first = wq_head.first;
  assign o_job_last  = wq_head.last;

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
  else $error("bzm_axi_write: AW changed before AWREADY");
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && !o_bready |=> i_bvalid && $stable(
      {i_bid, i_bresp}
  ))
  else $error("bzm_axi_write: B changed before BREADY");
  a_wq_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_push |-> 32'(wq_count_r) < WQ_ENTRIES)
  else $error("bzm_axi_write: W job queue overflow");
  a_job_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_pop |-> o_job_valid)
  else $error("bzm_axi_write: W job taken from an empty queue");
  a_bid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> 32'(i_bid) < WB_ENTRIES)
  else $error("bzm_axi_write: BID %0d beyond the write buffer", i_bid);

  // Burst tracking for the checks
  logic [WB_ENTRIES-1:0] wr_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r <= '0;
    end else begin
      if (o_awvalid && i_awready) begin
        wr_busy_r[o_awid[WB_W-1:0]] <= 1'b1;
      end
      if (i_bvalid && o_bready) begin
        wr_busy_r[i_bid[WB_W-1:0]] <= 1'b0;
      end
    end
  end

  a_one_write_per_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && i_awready |-> !wr_busy_r[o_awid[WB_W-1:0]])
  else $error("bzm_axi_write: second write burst on AWID %0d", o_awid);
  a_b_known_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && o_bready |-> wr_busy_r[i_bid[WB_W-1:0]])
  else $error("bzm_axi_write: B for AWID %0d with no write", i_bid);
`endif

endmodule
