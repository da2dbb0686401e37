// Fill buffer, response assembly and the write buffer data port of the data unit.
module bzm_data_out
  import bzm_pkg::*;
#(
  parameter  int unsigned RSPQ_DEPTH = 4,
  localparam int unsigned RSPQ_CNT_W = $clog2(RSPQ_DEPTH) + 1
) (
  input  logic                                               i_clk,
  input  logic                                               i_rst_n,
  input  logic                                               i_walk_read,
  input  logic                                               i_walk_half,
  input  logic           [     ENTRY_W-1:0]                  i_walk_entry,
  input  logic                                               i_fill_write,
  input  logic           [SECTOR_BYTES-1:0]                  i_fill_kept,
  input  logic           [    SECTOR_W-1:0]                  i_fill_sector,
  input  logic           [     ENTRY_W-1:0]                  i_fill_entry,
  input  logic           [ SECTOR_BITS-1:0]                  i_fill_data,
  input  logic           [     SECTORS-1:0]                  i_copy,
  input  logic           [     ENTRY_W-1:0]                  i_copy_entry,
  input  logic           [     SECTORS-1:0][SECTOR_BITS-1:0] i_bank_rdata,
  input  logic                                               i_fb_catch,
  input  logic                                               i_fb_catch_half,
  input  logic                                               i_push_valid,
  input  rsp_head_t                                          i_push_head,
  input  logic                                               i_push_banks,
  input  logic                                               i_push_fb,
  input  logic                                               i_push_half,
  input  logic                                               i_wbd_valid,
  input  logic                                               i_wbd_victim,
  input  logic           [        WB_W-1:0]                  i_wbd_idx,
  input  logic           [    SECTOR_W-1:0]                  i_wbd_sector,
  input  logic           [SECTOR_BYTES-1:0]                  i_wbd_strobe,
  input  logic           [ SECTOR_BITS-1:0]                  i_wbd_data,
  input  logic                                               i_capture_valid,
  input  logic           [        WB_W-1:0]                  i_capture_idx,
  output logic           [  RSPQ_CNT_W-1:0]                  o_rspq_count,
  output logic                                               o_wbd_wr_valid,
  output wb_data_write_t                                     o_wbd_wr,
  output logic                                               o_wb_capture_valid,
  output logic           [        WB_W-1:0]                  o_wb_capture_idx,
  input  logic                                               i_fence_rsp_valid,
  input  rsp_head_t                                          i_fence_rsp,
  output logic                                               o_fence_rsp_ready,
  output logic                                               o_rsp_valid,
  input  logic                                               i_rsp_ready,
  output logic           [             1:0]                  o_rsp_op,
  output logic           [    REQ_ID_W-1:0]                  o_rsp_id,
  output logic           [   TXN_TAG_W-1:0]                  o_rsp_tag,
  output logic           [  CHUNK_BITS-1:0]                  o_rsp_data,
  output logic                                               o_rsp_error
);

  // FILL BUFFER
  logic [SECTORS-1:0] fb_re;
  logic [SECTORS-1:0] fb_we;
  logic [ENTRY_W-1:0] fb_waddr[SECTORS];
  logic [SECTOR_BITS-1:0] fb_wdata[SECTORS];
  logic [SECTOR_BITS-1:0] fb_wmask[SECTORS];
  logic [SECTOR_BITS-1:0] fill_take_bits;
  logic [SECTOR_BITS-1:0] fb_rdata[SECTORS];
  logic [CHUNK_BITS-1:0] fb_chunk_r;

  // RESPONSES
  logic [CHUNK_BITS-1:0] rsp_push_data;

  // WRITE BUFFER DATA
  logic wbd_valid_r;
  wb_data_write_t wbd_r;
  logic capture_valid_r;
  logic [WB_W-1:0] capture_idx_r;
  logic capture_out_valid_r;
  logic [WB_W-1:0] capture_out_idx_r;

  // FILL BUFFER
  // Walk reads are issued whenever a walk op waits, and the data of the issuing
  // one is caught in the next cycle. A beat leaves the write-target bytes of its
  // entry's line alone, as in the array.
  always_comb begin
    for (int i = 0; i < SECTOR_BYTES; i++) begin
      fill_take_bits[i*8+:8] = {8{!i_fill_kept[i]}};
    end
  end

  always_comb begin
    for (int s = 0; s < SECTORS; s++) begin
      logic fill_here;
      fill_here   = i_fill_write && i_fill_sector == SECTOR_W'(s);
      fb_re[s]    = i_walk_read && i_walk_half == s[1];
      fb_we[s]    = i_copy[s] || fill_here;
      fb_waddr[s] = i_copy[s] ? i_copy_entry : i_fill_entry;
      fb_wdata[s] = i_copy[s] ? i_bank_rdata[s] : i_fill_data;
      fb_wmask[s] = i_copy[s] ? '1 : fill_take_bits;
    end
  end

  for (genvar s = 0; s < SECTORS; s++) begin : g_fb
    bzm_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(SECTOR_BITS)
    ) u_fb (
      .i_clk  (i_clk),
      .i_re   (fb_re[s]),
      .i_raddr(i_walk_entry),
      .o_rdata(fb_rdata[s]),
      .i_we   (fb_we[s]),
      .i_waddr(fb_waddr[s]),
      .i_wdata(fb_wdata[s]),
      .i_wmask(fb_wmask[s])
    );
  end

  always_ff @(posedge i_clk) begin
    if (i_fb_catch) begin
      fb_chunk_r <= i_fb_catch_half ? {fb_rdata[3], fb_rdata[2]} : {fb_rdata[1], fb_rdata[0]};
    end
  end

  // RESPONSES
  always_comb begin
    if (i_push_banks) begin
      rsp_push_data = i_push_half ? {i_bank_rdata[3], i_bank_rdata[2]} :
        {i_bank_rdata[1], i_bank_rdata[0]};
    end else if (i_push_fb) begin
      rsp_push_data = fb_chunk_r;
    end else begin
      rsp_push_data = '0;
    end
  end

  bzm_data_rsp #(
    .DEPTH(RSPQ_DEPTH)
  ) u_rsp (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_push_valid (i_push_valid),
    .i_push_head  (i_push_head),
    .i_push_data  (rsp_push_data),
    .o_count      (o_rspq_count),
    .i_fence_valid(i_fence_rsp_valid),
    .i_fence      (i_fence_rsp),
    .o_fence_ready(o_fence_rsp_ready),
    .o_rsp_valid  (o_rsp_valid),
    .i_rsp_ready  (i_rsp_ready),
    .o_rsp_op     (o_rsp_op),
    .o_rsp_id     (o_rsp_id),
    .o_rsp_tag    (o_rsp_tag),
    .o_rsp_data   (o_rsp_data),
    .o_rsp_error  (o_rsp_error)
  );

  // WRITE BUFFER DATA
  // Capture follows the last data write of the entry by one cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbd_valid_r         <= 1'b0;
      capture_valid_r     <= 1'b0;
      capture_out_valid_r <= 1'b0;
    end else begin
      wbd_valid_r         <= i_wbd_valid;
      capture_valid_r     <= i_capture_valid;
      capture_out_valid_r <= capture_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wbd_valid) begin
      wbd_r.idx    <= i_wbd_idx;
      wbd_r.sector <= i_wbd_sector;
      wbd_r.data   <= i_wbd_victim ? i_bank_rdata[i_wbd_sector] : i_wbd_data;
      wbd_r.strobe <= i_wbd_strobe;
    end
    capture_idx_r     <= i_capture_idx;
    capture_out_idx_r <= capture_idx_r;
  end

  assign o_wbd_wr_valid     = wbd_valid_r;
  assign o_wbd_wr           = wbd_r;
  assign o_wb_capture_valid = capture_out_valid_r;
  assign o_wb_capture_idx   = capture_out_idx_r;

endmodule
