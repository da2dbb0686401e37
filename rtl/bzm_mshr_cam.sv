// Address CAM of the MSHR file, compared and picked in T1 and registered for T2.
module bzm_mshr_cam
  import bzm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input lookup_t i_lookup,
    output mshr_lookup_t o_t2,
    output logic [ENTRIES-1:0] o_t2_line_match,  // entries holding the T2 line
    input logic [ENTRIES-1:0] i_valid,
    input logic [ENTRIES-1:0][LINE_W-1:0] i_line,
    input logic [ENTRIES-1:0] i_allocating,
    input logic [ENTRIES-1:0][WAY_W-1:0] i_way,
    input scope_e [ENTRIES-1:0] i_scope,
    input logic [ENTRIES-1:0] i_closed,
    input logic [ENTRIES-1:0] i_superseded,
    input logic [ENTRIES-1:0] i_issued,
    input logic [ENTRIES-1:0] i_filled,
    input logic [ENTRIES-1:0] i_started,  // a fill beat has arrived
    input logic [ENTRIES-1:0][SECTORS-1:0] i_fetch,
    input logic [ENTRIES-1:0][SECTORS-1:0] i_copied,
    input logic [ENTRIES-1:0][SECTORS-1:0] i_wt,
    input logic [ENTRIES-1:0][SECTORS-1:0] i_read,  // sectors of the halves with read targets
    input logic i_alloc_valid,
    input logic [ENTRY_W-1:0] i_alloc_entry,
    input mshr_alloc_t i_alloc,
    input logic i_merge_valid,
    input mshr_merge_t i_merge,
    input fence_mark_t i_close,
    input logic i_issue_valid,
    input logic [ENTRY_W-1:0] i_issue_entry,
    input logic i_beat_valid,
    input logic [ENTRY_W-1:0] i_beat_entry,
    input logic i_fill_done,
    input logic [ENTRY_W-1:0] i_fill_entry,
    input logic i_free_valid,
    input logic [ENTRY_W-1:0] i_free_entry
);

  localparam int unsigned SCOPES = 3;

  // one merge-open entry of the looked-up line
  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] entry;
    logic               allocating;
    logic               issued;
    logic [SECTORS-1:0] fetch;
    logic [SECTORS-1:0] copied;
  } open_entry_t;

  // PICK HELPERS
  // A binary tree of two-way selects finds the lowest set entry and its index in
  // log2(ENTRIES) levels, with no prefix OR ahead of an encoder.
  typedef struct packed {
    logic               found;
    logic [ENTRY_W-1:0] entry;
    logic [WAY_W-1:0]   way;
  } pick_t;

  function automatic pick_t first_entry(input logic [ENTRIES-1:0] vec,
                                        input logic [ENTRIES-1:0][WAY_W-1:0] ways);
    pick_t node  [ENTRIES];
    pick_t left;
    pick_t right;
    for (int i = 0; i < ENTRIES; i++) begin
      node[i] = '{found: vec[i], entry: '0, way: ways[i]};
    end
    for (int level = 0; level < ENTRY_W; level++) begin
      for (int n = 0; n < (ENTRIES >> (level + 1)); n++) begin
        left = node[2*n];
        right = node[2*n+1];
        right.entry[level] = 1'b1;
        node[n] = left.found ? left : right;
        node[n].found = left.found || right.found;
      end
    end
    return node[0];
  endfunction

  function automatic logic [SECTORS-1:0] sector_union(
      input logic [ENTRIES-1:0] pick, input logic [ENTRIES-1:0][SECTORS-1:0] sectors);
    logic [SECTORS-1:0] bits;
    bits = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      bits = bits | (pick[i] ? sectors[i] : '0);
    end
    return bits;
  endfunction

  function automatic logic [SECTORS-1:0] half_sectors(input logic half);
    return half ? {2'b11, 2'b00} : {2'b00, 2'b11};
  endfunction

  function automatic logic [WAYS-1:0] way_union(input logic [ENTRIES-1:0] pick,
                                                input logic [ENTRIES-1:0][WAY_W-1:0] ways);
    logic [WAYS-1:0] bits;
    bits = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      bits = bits | (pick[i] ? WAYS'(1) << ways[i] : '0);
    end
    return bits;
  endfunction

  // T2 OCCUPANT
  // An allocation in this cycle is on the T2 line, which was looked up in the
  // previous cycle.
  logic              t2_valid_r;
  logic [LINE_W-1:0] t2_line_r;
  logic              same_line;
  logic              same_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t2_valid_r <= 1'b0;
      t2_line_r  <= '0;
    end else begin
      t2_valid_r <= i_lookup.valid;
      t2_line_r  <= i_lookup.line;
    end
  end

  assign same_line = i_lookup.valid && t2_line_r == i_lookup.line;
  assign same_set  = i_lookup.valid && line_set(t2_line_r) == line_set(i_lookup.line);

  // STAGE 1 COMPARE
  logic [ENTRIES-1:0] line_hit;
  logic [ENTRIES-1:0] match;
  logic [ENTRIES-1:0] set_match;
  logic [ENTRIES-1:0] open_match;
  logic [ENTRIES-1:0] free_onehot;
  logic [ENTRIES-1:0] fill_onehot;
  logic [ENTRIES-1:0] alloc_onehot;
  logic [ENTRIES-1:0] issue_onehot;
  logic [ENTRIES-1:0] beat_onehot;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      line_hit[i] = i_lookup.valid && i_line[i] == i_lookup.line;
      match[i] = line_hit[i] && i_valid[i];
      set_match[i] = i_lookup.valid && i_valid[i] && line_set(i_line[i]) == line_set(i_lookup.line);
      // A superseded entry takes no merges, because a read merged into it would miss
      // the array writes that the newer entry now owns.
      open_match[i] = match[i] && !i_closed[i] && !i_superseded[i] && !i_filled[i];
      free_onehot[i] = i_free_entry == ENTRY_W'(i);
      fill_onehot[i] = i_fill_entry == ENTRY_W'(i);
      alloc_onehot[i] = i_alloc_entry == ENTRY_W'(i);
      issue_onehot[i] = i_issue_entry == ENTRY_W'(i);
      beat_onehot[i] = i_beat_valid && i_beat_entry == ENTRY_W'(i);
    end
  end

  // The entry updates at T2 act on every entry of the T2 line, so the plain match
  // is kept as well, with this cycle's allocation in it. The free entry takes the
  // allocation's match whether or not it is allocated, because its valid bit masks
  // the match while it stays free, and so the late allocation decision stays out.
  logic [ENTRIES-1:0] line_match_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_match_r <= '0;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (alloc_onehot[i] && !i_valid[i]) begin
          line_match_r[i] <= same_line;
        end else begin
          line_match_r[i] <= line_hit[i];
        end
      end
    end
  end

  assign o_t2_line_match = line_match_r;

  // OPEN ENTRIES BY SCOPE
  // A line has at most one merge-open entry per scope, so each scope's entry is
  // gathered with an OR and needs no priority pick. The filling and issued entries
  // are matched one-hot, beside the index encode.
  open_entry_t              open_now     [SCOPES];
  logic        [SCOPES-1:0] open_filling;
  logic        [SCOPES-1:0] open_issuing;
  logic        [SCOPES-1:0] open_merged;

  always_comb begin
    for (int s = 0; s < SCOPES; s++) begin
      open_now[s]     = '0;
      open_filling[s] = 1'b0;
      open_issuing[s] = 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (open_match[i] && i_scope[i] == scope_e'(s)) begin
          open_filling[s]        = open_filling[s] | fill_onehot[i];
          open_issuing[s]        = open_issuing[s] | issue_onehot[i];
          open_now[s].valid      = 1'b1;
          open_now[s].entry      = open_now[s].entry | ENTRY_W'(i);
          open_now[s].allocating = open_now[s].allocating | i_allocating[i];
          open_now[s].issued     = open_now[s].issued | i_issued[i];
          open_now[s].fetch      = open_now[s].fetch | i_fetch[i];
          open_now[s].copied     = open_now[s].copied | i_copied[i];
        end
      end
      // a merge always goes to an open entry, so it is on the looked-up line
      // exactly when it names one of these
      open_merged[s] = open_now[s].valid && open_now[s].entry == i_merge.entry;
    end
  end

  // WRITER OF THE LINE
  // Superseding leaves at most one unfilled allocating entry per line that is not
  // superseded, so it is gathered with an OR as well. A beat of this cycle counts.
  logic [  ENTRIES-1:0] writer_match;
  logic                 writer_found;
  logic [  ENTRY_W-1:0] writer_index;
  logic                 writer_started;
  logic                 writer_filling;
  logic [  SECTORS-1:0] writer_fetch;

  assign writer_match = match & i_allocating & ~i_superseded & ~i_filled;

  always_comb begin
    writer_index   = '0;
    writer_started = 1'b0;
    writer_filling = 1'b0;
    writer_fetch   = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (writer_match[i]) begin
        writer_index   = writer_index | ENTRY_W'(i);
        writer_started = writer_started | i_started[i] | beat_onehot[i];
        writer_filling = writer_filling | fill_onehot[i];
        writer_fetch   = writer_fetch | i_fetch[i];
      end
    end
  end

  assign writer_found = writer_match != '0;

  // OTHER PICKS
  // The entry freed by the walk this cycle is left out of each pick, and named only
  // when no other entry qualifies, so the pick needs no correction afterwards.
  logic  [ENTRIES-1:0] owner;
  logic  [ENTRIES-1:0] pinning;
  logic  [ENTRIES-1:0] reading;
  pick_t               line_pick;
  pick_t               owner_pick;
  pick_t               pin_pick;
  logic  [  WAY_W-1:0] free_way;

  assign owner      = match & i_allocating;
  assign pinning    = set_match & i_allocating;
  assign reading    = match & i_allocating & ~i_superseded;
  assign line_pick  = first_entry(match & ~free_onehot, i_way);
  assign owner_pick = first_entry(owner & ~free_onehot, i_way);
  assign pin_pick   = first_entry(pinning & ~free_onehot, i_way);
  assign free_way   = i_way[i_free_entry];

  // UNIONS
  // Each union is formed with and without the entry that may leave it this cycle.
  logic [SECTORS-1:0] fill_all;
  logic [SECTORS-1:0] fill_but_filling;
  logic [SECTORS-1:0] read_filled;
  logic [SECTORS-1:0] read_filled_but_freed;
  logic [SECTORS-1:0] read_unfilled;
  logic [SECTORS-1:0] wt_all;
  logic [SECTORS-1:0] wt_but_freed;
  logic [   WAYS-1:0] pinned_all;
  logic [   WAYS-1:0] pinned_but_freed;
  logic [SECTORS-1:0] fill_kept;
  logic [SECTORS-1:0] read_kept;
  logic [SECTORS-1:0] wt_kept;
  logic [   WAYS-1:0] pinned_kept;

  assign fill_all              = sector_union(match & ~i_filled, i_fetch);
  assign fill_but_filling      = sector_union(match & ~i_filled & ~fill_onehot, i_fetch);
  assign read_filled           = sector_union(reading & i_filled, i_read);
  assign read_filled_but_freed = sector_union(reading & i_filled & ~free_onehot, i_read);
  assign read_unfilled         = sector_union(reading & ~i_filled, i_read);
  assign wt_all                = sector_union(match, i_wt);
  assign wt_but_freed          = sector_union(match & ~free_onehot, i_wt);
  assign pinned_all            = way_union(pinning, i_way);
  assign pinned_but_freed      = way_union(pinning & ~free_onehot, i_way);

  assign fill_kept             = i_fill_done ? fill_but_filling : fill_all;
  assign read_kept             = i_free_valid ? read_filled_but_freed : read_filled;
  assign wt_kept               = i_free_valid ? wt_but_freed : wt_all;
  assign pinned_kept           = i_free_valid ? pinned_but_freed : pinned_all;

  // T2 RESULT
  // The result is formed for each command that T2 can give this cycle, with this
  // cycle's fill, issue and free applied, so that T2 sees the state at its start.
  // The command valids come late from the decision and only pick among them.
  typedef enum logic [2:0] {
    CMD_NONE,
    CMD_ALLOC_LINE,   // allocation on the looked-up line
    CMD_ALLOC_OTHER,  // allocation on another line, which may share the set
    CMD_MERGE,
    CMD_CLOSE
  } command_e;

  localparam int unsigned COMMANDS = 5;

  mshr_lookup_t               t2_by_command[COMMANDS];
  mshr_lookup_t               t2_nxt;
  mshr_lookup_t               t2_r;
  open_entry_t                open_nxt     [  SCOPES];
  logic                       alloc_line;
  logic                       alloc_pin;
  logic                       merge_line;
  logic                       merge_read;
  logic                       close_here;
  logic                       merge_found;
  logic                       alloc_found;
  logic         [SECTORS-1:0] alloc_read;

  assign alloc_read = i_alloc.allocating && !i_alloc.target.is_write ? half_sectors(
      i_alloc.target.half
  ) : '0;

  always_comb begin
    for (int c = 0; c < COMMANDS; c++) begin
      alloc_line = command_e'(c) == CMD_ALLOC_LINE;
      alloc_pin  = (command_e'(c) == CMD_ALLOC_LINE || command_e'(c) == CMD_ALLOC_OTHER)
                 && same_set && i_alloc.allocating;
      merge_line = command_e'(c) == CMD_MERGE && open_merged != '0;
      close_here = command_e'(c) == CMD_CLOSE;
      merge_read = 1'b0;

      // open entries after the command
      for (int s = 0; s < SCOPES; s++) begin
        open_nxt[s] = open_now[s];
        if ((close_here && (i_close.all || scope_e'(s) >= i_close.scope))
            || (alloc_line && i_alloc.scope == scope_e'(s)) || (i_fill_done && open_filling[s])) begin
          open_nxt[s].valid = 1'b0;
        end
        if (alloc_line && i_alloc.supersede && open_now[s].allocating) begin
          open_nxt[s].valid = 1'b0;
        end
        if (i_issue_valid && open_issuing[s]) begin
          open_nxt[s].issued = 1'b1;
        end
        if (merge_line && open_merged[s]) begin
          open_nxt[s].fetch = open_now[s].fetch | i_merge.add_fetch;
          merge_read        = open_now[s].allocating;
        end
        if (alloc_line && i_alloc.scope == scope_e'(s) && !i_alloc.closed) begin
          open_nxt[s]            = '0;
          open_nxt[s].valid      = 1'b1;
          open_nxt[s].entry      = i_alloc_entry;
          open_nxt[s].allocating = i_alloc.allocating;
          open_nxt[s].fetch      = i_alloc.fetch;
          open_nxt[s].copied     = i_alloc.copied;
        end
      end

      // merge candidate, the narrowest scope that serves the request first
      t2_by_command[c] = '0;
      merge_found      = 1'b0;
      alloc_found      = 1'b0;
      for (int s = 0; s < SCOPES; s++) begin
        if (!merge_found && open_nxt[s].valid && scope_e'(s) >= i_lookup.scope) begin
          merge_found = 1'b1;
          t2_by_command[c].merge_valid = 1'b1;
          t2_by_command[c].merge_entry = open_nxt[s].entry;
          t2_by_command[c].merge_allocating = open_nxt[s].allocating;
          t2_by_command[c].merge_issued = open_nxt[s].issued;
          t2_by_command[c].merge_sectors    = open_nxt[s].allocating
                                            ? open_nxt[s].fetch
                                            : open_nxt[s].fetch | open_nxt[s].copied;
        end
        if (open_nxt[s].valid && !open_nxt[s].allocating) begin
          t2_by_command[c].copied_sectors = t2_by_command[c].copied_sectors | open_nxt[s].copied;
        end
        if (!alloc_found && open_nxt[s].valid && open_nxt[s].allocating) begin
          alloc_found                        = 1'b1;
          t2_by_command[c].alloc_entry_valid = 1'b1;
          t2_by_command[c].alloc_entry       = open_nxt[s].entry;
        end
      end

      // the writer of the line
      if (alloc_line && i_alloc.allocating) begin
        t2_by_command[c].writer_valid = 1'b1;
        t2_by_command[c].writer_entry = i_alloc_entry;
        t2_by_command[c].writer_fetch = i_alloc.fetch;
      end else begin
        t2_by_command[c].writer_valid   = writer_found && !(i_fill_done && writer_filling);
        t2_by_command[c].writer_entry   = writer_index;
        t2_by_command[c].writer_started = writer_started;
        t2_by_command[c].writer_fetch   = writer_fetch;
      end

      // any entry of the line
      if (alloc_line) begin
        t2_by_command[c].line_pending = 1'b1;
        t2_by_command[c].line_entry   = i_alloc_entry;
      end else if (line_pick.found) begin
        t2_by_command[c].line_pending = 1'b1;
        t2_by_command[c].line_entry   = line_pick.entry;
      end else if (match != '0) begin
        t2_by_command[c].line_pending = !i_free_valid;
        t2_by_command[c].line_entry   = i_free_entry;
      end

      // an allocating entry of the line and its way
      if (alloc_line && i_alloc.allocating) begin
        t2_by_command[c].alloc_pending = 1'b1;
        t2_by_command[c].alloc_way     = i_alloc.way;
      end else if (owner_pick.found) begin
        t2_by_command[c].alloc_pending = 1'b1;
        t2_by_command[c].alloc_way     = owner_pick.way;
      end else if (owner != '0) begin
        t2_by_command[c].alloc_pending = !i_free_valid;
        t2_by_command[c].alloc_way     = free_way;
      end

      // a pinning entry of the set
      if (alloc_pin) begin
        t2_by_command[c].pin_entry = i_alloc_entry;
      end else if (pin_pick.found) begin
        t2_by_command[c].pin_entry = pin_pick.entry;
      end else if (pinning != '0) begin
        t2_by_command[c].pin_entry = i_free_entry;
      end

      // sector and way unions
      t2_by_command[c].fill_sectors = fill_kept;
      t2_by_command[c].read_sectors = read_kept;
      t2_by_command[c].wt_sectors   = wt_kept;
      t2_by_command[c].pinned_ways  = pinned_kept;
      if (!(alloc_line && i_alloc.supersede)) begin
        t2_by_command[c].read_sectors = t2_by_command[c].read_sectors | read_unfilled;
      end
      if (alloc_line) begin
        t2_by_command[c].fill_sectors = t2_by_command[c].fill_sectors | i_alloc.fetch;
        t2_by_command[c].read_sectors = t2_by_command[c].read_sectors | alloc_read;
        t2_by_command[c].wt_sectors   = t2_by_command[c].wt_sectors | i_alloc.wt_sectors;
      end
      if (alloc_pin) begin
        t2_by_command[c].pinned_ways = t2_by_command[c].pinned_ways | WAYS'(1) << i_alloc.way;
      end
      if (merge_line) begin
        t2_by_command[c].fill_sectors = t2_by_command[c].fill_sectors | i_merge.add_fetch;
        t2_by_command[c].wt_sectors   = t2_by_command[c].wt_sectors | i_merge.wt_sectors;
        if (merge_read && !i_merge.target.is_write) begin
          t2_by_command[c].read_sectors = t2_by_command[c].read_sectors |
              half_sectors(i_merge.target.half);
        end
      end
    end
  end

  always_comb begin
    if (i_alloc_valid) begin
      t2_nxt = same_line ? t2_by_command[CMD_ALLOC_LINE] : t2_by_command[CMD_ALLOC_OTHER];
    end else if (i_merge_valid) begin
      t2_nxt = t2_by_command[CMD_MERGE];
    end else if (i_close.valid) begin
      t2_nxt = t2_by_command[CMD_CLOSE];
    end else begin
      t2_nxt = t2_by_command[CMD_NONE];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t2_r <= '0;
    end else begin
      t2_r <= t2_nxt;
    end
  end

  assign o_t2 = t2_r;

  // UNUSED FIELDS
  logic unused_inputs;
  assign unused_inputs = ^{line_pick.way, owner_pick.entry, pin_pick.way, t2_valid_r,
                           i_alloc.line, i_alloc.epoch, i_alloc.group, i_alloc.quiet,
                           i_alloc.target.id, i_alloc.target.tag, i_merge.target.id, i_merge.target.tag,
                           i_close.slot, i_lookup.sectors, i_lookup.group, i_lookup.is_write,
                           i_lookup.is_read, i_lookup.is_release, i_lookup.id};

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic int unsigned open_count(input scope_e scope);
    int unsigned count;
    count = 0;
    for (int i = 0; i < ENTRIES; i++) begin
      count = count + 32'(open_match[i] && i_scope[i] == scope);
    end
    return count;
  endfunction

  a_one_open_die :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_count(SCOPE_DIE) <= 1)
  else $error("bzm_mshr_cam: two merge-open die entries on the looked-up line");
  a_one_open_device :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_count(SCOPE_DEVICE) <= 1)
  else $error("bzm_mshr_cam: two merge-open device entries on the looked-up line");
  a_one_open_system :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_count(SCOPE_SYSTEM) <= 1)
  else $error("bzm_mshr_cam: two merge-open system entries on the looked-up line");
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      writer_match
  ))
  else $error("bzm_mshr_cam: two unfilled allocating entries of the looked-up line not superseded");
  a_alloc_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> t2_valid_r && i_alloc.line == t2_line_r)
  else $error("bzm_mshr_cam: allocation line differs from the looked-up T2 line");
  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_alloc_valid, i_merge_valid, i_close.valid}
  ))
  else $error("bzm_mshr_cam: more than one T2 command in a cycle");
  a_alloc_scope :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> i_alloc.scope != scope_e'(SCOPES))
  else $error("bzm_mshr_cam: allocation with the reserved scope");
`endif

endmodule
