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
  input  logic                          i_handover_valid,
  input  logic       [     ENTRY_W-1:0] i_handover_from,
  input  logic       [     ENTRY_W-1:0] i_handover_to,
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
  logic wt_we;
  logic [ENTRY_W-1:0] wt_waddr;
  logic [LINE_MASK_W-1:0] wt_word;
  logic [LINE_MASK_W-1:0] wt_word_mask;
  logic wt_re;
  logic [ENTRY_W-1:0] wt_raddr;

  // MASK HANDOVER
  logic hand_read_r;  // the older entry's word is read in this cycle
  logic [ENTRY_W-1:0] hand_read_from_r;
  logic [ENTRY_W-1:0] hand_read_to_r;
  logic hand_write_r;  // the word is written to the new entry in this cycle
  logic [ENTRY_W-1:0] hand_write_to_r;
  logic hand_write_stored_r;
  logic hand_write_fwd_r;
  logic [LINE_MASK_W-1:0] hand_fwd_word_r;
  logic [LINE_MASK_W-1:0] hand_word;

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

  // bytes of a sector in the handover word being written
  function automatic logic [SECTOR_BYTES-1:0] hand_bits(input logic [ENTRY_W-1:0] entry,
                                                        input logic [SECTOR_W-1:0] sector);
    logic [SECTOR_BYTES-1:0] bits;
    bits = '0;
    if (hand_write_r && hand_write_to_r == entry) begin
      bits = hand_word[sector*SECTOR_BYTES+:SECTOR_BYTES];
    end
    return bits;
  endfunction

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
        end else if (hand_write_r && hand_write_to_r == ENTRY_W'(e)) begin
          wt_valid_r[e] <= 1'b1;
        end
      end
    end
  end

  assign wt_place = wt_wr_r.half ? {wt_wr_r.mask, MASK_W'(0)} : {MASK_W'(0), wt_wr_r.mask};
  assign wt_wdata = wt_valid_r[wt_wr_r.entry] ? '1 : wt_place;
  assign wt_wmask = wt_valid_r[wt_wr_r.entry] ? wt_place : '1;

  // MASK HANDOVER
  // A superseding entry takes the older entry's mask word, so that its fill keeps
  // those bytes too. The copy is registered from the command, reads the word in
  // the next cycle, when the read port is kept from fill beats, and writes it one
  // cycle later. The request pipeline makes no write target in the cycle after a
  // handover, so that write never meets a merge. The copy written in the cycle of
  // the read is forwarded, because a third entry can take over the second at once.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hand_read_r  <= 1'b0;
      hand_write_r <= 1'b0;
    end else begin
      hand_read_r  <= i_handover_valid;
      hand_write_r <= hand_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hand_read_from_r    <= i_handover_from;
    hand_read_to_r      <= i_handover_to;
    hand_write_to_r     <= hand_read_to_r;
    hand_write_stored_r <= wt_valid_r[hand_read_from_r];
    hand_write_fwd_r    <= hand_write_r && hand_write_to_r == hand_read_from_r;
    hand_fwd_word_r     <= hand_word;
  end

  assign hand_word = hand_write_fwd_r ? hand_fwd_word_r :
      (hand_write_stored_r ? wt_rdata : '0);

  assign wt_we        = wt_wr_r.valid || hand_write_r;
  assign wt_waddr     = hand_write_r ? hand_write_to_r : wt_wr_r.entry;
  assign wt_word      = hand_write_r ? hand_word : wt_wdata;
  assign wt_word_mask = hand_write_r ? '1 : wt_wmask;
  assign wt_re        = hand_read_r || i_fill_valid;
  assign wt_raddr     = hand_read_r ? hand_read_from_r : i_fill.entry;

  bzm_ram_1r1w #(
    .DEPTH(ENTRIES),
    .WIDTH(LINE_MASK_W)
  ) u_wt (
    .i_clk  (i_clk),
    .i_re   (wt_re),
    .i_raddr(wt_raddr),
    .o_rdata(wt_rdata),
    .i_we   (wt_we),
    .i_waddr(wt_waddr),
    .i_wdata(wt_word),
    .i_wmask(wt_word_mask)
  );

  // FILL STAGE
  // Beats outside the fetch mask are taken and dropped here.
  assign o_fill_ready = i_rst_n && (!fill_valid_r || i_issue) && !hand_read_r;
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
      fill_fwd_r      <= fill_clear_hit ? '0 : wt_bits(wt_wr_r, i_fill.entry, i_fill.sector)
          | hand_bits(i_fill.entry, i_fill.sector);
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

  a_handover_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hand_write_r && wt_wr_r.valid))
  else $error("bzm_data: write-target merge in the cycle of a mask handover write");
`endif

endmodule
