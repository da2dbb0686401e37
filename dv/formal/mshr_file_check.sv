// Watched target and open entries of the MSHR file: every target leaves the walk
// once, and a line has at most one merge-open entry per scope.
module bzm_mshr_file_check
  import bzm_pkg::*;
(
  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic                            i_alloc_valid,
  input mshr_alloc_t                     i_alloc,
  input logic                            i_merge_valid,
  input mshr_merge_t                     i_merge,
  input logic        [      ENTRY_W-1:0] o_free_entry,
  input logic                            o_walk_valid,
  input walk_t                           o_walk,
  input logic                            i_walk_ready,
  input logic                            o_freed_valid,
  input logic        [      ENTRY_W-1:0] o_freed,
  input logic        [      ENTRIES-1:0] valid_r,
  input logic        [      ENTRIES-1:0] closed_r,
  input logic        [      ENTRIES-1:0] superseded_r,
  input logic        [      ENTRIES-1:0] filled_r,
  input logic        [ENTRIES-1:0][LINE_W-1:0] line_r,
  input scope_e      [      ENTRIES-1:0] scope_r
);

  // WATCHED TARGET
  // The harness sets the low tag bit of one target in the run and of no other.
  logic               added_r;
  logic               left_r;
  logic [ENTRY_W-1:0] entry_r;
  target_t            target_r;
  logic               add_alloc;
  logic               add_merge;
  logic               walk_fire;
  logic               walk_watched;

  assign add_alloc    = i_alloc_valid && i_alloc.target.tag[0];
  assign add_merge    = i_merge_valid && i_merge.target.tag[0];
  assign walk_fire    = o_walk_valid && i_walk_ready;
  assign walk_watched = walk_fire && o_walk.target.tag[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      added_r  <= 1'b0;
      left_r   <= 1'b0;
      entry_r  <= '0;
      target_r <= '0;
    end else begin
      if (add_alloc || add_merge) begin
        added_r  <= 1'b1;
        entry_r  <= add_alloc ? o_free_entry : i_merge.entry;
        target_r <= add_alloc ? i_alloc.target : i_merge.target;
      end
      if (walk_watched) begin
        left_r <= 1'b1;
      end
    end
  end

  // A target that leaves is the watched one, whole and from its own entry, and
  // only once. An entry freed while the watched target is still in it must be
  // answering it in that cycle.
  logic wrong_exit;
  logic lost;

  assign wrong_exit = walk_watched
                   && (!added_r || left_r || o_walk.entry != entry_r || o_walk.target != target_r);
  assign lost       = o_freed_valid && added_r && !left_r && o_freed == entry_r && !walk_watched;

  // OPEN ENTRIES
  logic [ENTRIES-1:0] open;
  logic               open_twice;

  assign open = valid_r & ~closed_r & ~superseded_r & ~filled_r;

  always_comb begin
    open_twice = 1'b0;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = i + 1; j < ENTRIES; j++) begin
        if (open[i] && open[j] && line_r[i] == line_r[j] && scope_r[i] == scope_r[j]) begin
          open_twice = 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (i_rst_n) begin
`ifdef MSHR_CHECK_WALK
      p_walk_once : assert (!wrong_exit);
      p_walk_kept : assert (!lost);
`endif
`ifdef MSHR_CHECK_OPEN
      p_open_unique : assert (!open_twice);
`endif
    end
  end

endmodule
