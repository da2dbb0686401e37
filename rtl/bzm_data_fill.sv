// Fill stage of the data unit, with the write-target masks that guard fill beats.
module bzm_data_fill
  import bzm_pkg::*;
#(
  parameter int unsigned PEND_W = 4
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_merge_valid,
  input  logic       [     ENTRY_W-1:0] i_merge_entry,
  input  logic                          i_merge_half,
  input  logic       [      MASK_W-1:0] i_merge_mask,
  input  logic                          i_fill_valid,
  input  fill_beat_t                    i_fill,
  output logic                          o_fill_ready,
  input  fill_info_t                    i_fill_info,
  input  logic       [      PEND_W-1:0] i_pending_nxt,
  input  logic                          i_head_done,
  input  logic                          i_issue,
  output logic                          o_keep,
  output logic                          o_valid,
  output fill_beat_t                    o_beat,
  output fill_info_t                    o_info,
  output logic       [      PEND_W-1:0] o_ahead,
  output logic                          o_array,
  output logic                          o_rmw,
  output logic       [     SECTORS-1:0] o_banks,
  output logic       [SECTOR_BYTES-1:0] o_kept_bytes
);

  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    logic               half;
    logic [MASK_W-1:0]  mask;
  } wt_write_t;

  function automatic logic [SECTOR_BYTES-1:0] wt_bits(
    input wt_write_t wt_write, input logic [ENTRY_W-1:0] entry, input logic [SECTOR_W-1:0] sector);
    logic [SECTOR_BYTES-1:0] bits;
    bits = '0;
    if (wt_write.valid && wt_write.entry == entry && wt_write.half == sector[1]) begin
      bits = wt_write.mask[sector[0]*SECTOR_BYTES+:SECTOR_BYTES];
    end
    return bits;
  endfunction

  // WRITE-TARGET MASKS
  wt_write_t wt_wr_r;
  logic wt_clear_r;
  logic [ENTRY_W-1:0] wt_clear_entry_r;
  logic [ENTRIES-1:0] wt_valid_r;
  logic [LINE_MASK_W-1:0] wt_wdata;
  logic [LINE_MASK_W-1:0] wt_wmask;
  logic [LINE_MASK_W-1:0] wt_place;
  logic [LINE_MASK_W-1:0] wt_rdata;

  // FILL STAGE
  logic fill_take;
  logic fill_keep;
  logic fill_clear_hit;
  logic fill_valid_r;
  fill_beat_t fill_r;
  fill_info_t fill_info_r;
  logic [PEND_W-1:0] fill_ahead_r;
  logic fill_first_r;
  logic fill_wt_valid_r;
  logic [SECTOR_BYTES-1:0] fill_fwd_r;
  logic [SECTOR_BYTES-1:0] fill_wt_r;
  logic [SECTOR_BYTES-1:0] f_wt;
  logic f_array;

  // WRITE-TARGET MASKS
  // The mask is merged at the command's arrival, in T2 order. A clear valid bit
  // stands for an all-zero mask, so the first write of an entry overwrites the word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_wr_r.valid <= 1'b0;
    end else begin
      wt_wr_r.valid <= i_merge_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wt_wr_r.entry <= i_merge_entry;
    wt_wr_r.half  <= i_merge_half;
    wt_wr_r.mask  <= i_merge_mask;
  end

  // The clear of the last beat waits one cycle, so that a merge decided in the
  // same cycle as that beat lands first.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_clear_r <= 1'b0;
    end else begin
      wt_clear_r <= fill_take && i_fill.last;
    end
  end

  always_ff @(posedge i_clk) begin
    wt_clear_entry_r <= i_fill.entry;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_valid_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (wt_clear_r && wt_clear_entry_r == ENTRY_W'(e)) begin
          wt_valid_r[e] <= 1'b0;
        end else if (wt_wr_r.valid && wt_wr_r.entry == ENTRY_W'(e)) begin
          wt_valid_r[e] <= 1'b1;
        end
      end
    end
  end

  assign wt_place = wt_wr_r.half ? {wt_wr_r.mask, MASK_W'(0)} : {MASK_W'(0), wt_wr_r.mask};
  assign wt_wdata = wt_valid_r[wt_wr_r.entry] ? '1 : wt_place;
  assign wt_wmask = wt_valid_r[wt_wr_r.entry] ? wt_place : '1;

  bzm_ram_1r1w #(
    .DEPTH(ENTRIES),
    .WIDTH(LINE_MASK_W)
  ) u_wt (
    .i_clk  (i_clk),
    .i_re   (i_fill_valid),
    .i_raddr(i_fill.entry),
    .o_rdata(wt_rdata),
    .i_we   (wt_wr_r.valid),
    .i_waddr(wt_wr_r.entry),
    .i_wdata(wt_wdata),
    .i_wmask(wt_wmask)
  );

  // FILL STAGE
  // Beats outside the fetch mask are taken and dropped here.
  assign o_fill_ready = i_rst_n && (!fill_valid_r || i_issue);
  assign fill_take    = i_fill_valid && o_fill_ready;
  assign fill_keep    = fill_take && i_fill_info.in_fetch;

  // The entry's clear still pending from the beat before counts as done.
  assign fill_clear_hit = wt_clear_r && wt_clear_entry_r == i_fill.entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_valid_r <= 1'b0;
      fill_ahead_r <= '0;
      fill_first_r <= 1'b0;
    end else begin
      fill_valid_r <= fill_keep || (fill_valid_r && !i_issue);
      fill_first_r <= fill_keep;
      if (fill_keep) begin
        fill_ahead_r <= i_pending_nxt;
      end else if (i_head_done && fill_ahead_r != '0) begin
        fill_ahead_r <= fill_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_keep) begin
      fill_r          <= i_fill;
      fill_info_r     <= i_fill_info;
      fill_wt_valid_r <= wt_valid_r[i_fill.entry] && !fill_clear_hit;
      fill_fwd_r      <= fill_clear_hit ? '0 : wt_bits(wt_wr_r, i_fill.entry, i_fill.sector);
    end
    fill_wt_r <= f_wt;
  end

  // Bytes under the write-target mask keep the array contents. The mask word is
  // read as the beat is taken. The merges of that cycle and the one before are
  // still in flight to the RAM, so both are forwarded, and later merges are younger.
  always_comb begin
    logic [SECTOR_BYTES-1:0] stored;
    stored = fill_wt_valid_r ? wt_rdata[fill_r.sector*SECTOR_BYTES+:SECTOR_BYTES] : '0;
    f_wt = fill_first_r ? stored | fill_fwd_r | wt_bits(wt_wr_r, fill_r.entry, fill_r.sector) :
        fill_wt_r;
  end

  assign f_array = fill_info_r.allocating && !fill_info_r.superseded;

  // OUTPUTS
  assign o_keep       = fill_keep;
  assign o_valid      = fill_valid_r;
  assign o_beat       = fill_r;
  assign o_info       = fill_info_r;
  assign o_ahead      = fill_ahead_r;
  assign o_array      = f_array;
  assign o_rmw        = f_wt != '0;
  assign o_banks      = f_array ? SECTORS'(1) << fill_r.sector : '0;
  assign o_kept_bytes = f_wt;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fill_info :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_take |-> !$isunknown(
      {i_fill.entry, i_fill.sector, i_fill.last, i_fill_info}
  ))
  else $error("bzm_data: fill beat taken without its entry state");

  // COVER POINTS
  c_fill_around_partial_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      fill_valid_r && fill_first_r && f_array && f_wt != '0 && f_wt != '1);
`endif

endmodule
