// Unit testbench of the MSHR file against a reference model of its interface rules.
module tb;
  import bzm_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned LINE_POOL = 12;

  typedef enum int {
    ACT_AUTO,
    ACT_NONE,
    ACT_ALLOC,
    ACT_MERGE,
    ACT_FENCE
  } action_e;

  // DUT PORTS
  logic                            clk;
  logic                            rst_n;
  lookup_t                         lookup;
  mshr_lookup_t                    t2;
  logic         [ ENTRY_CNT_W-1:0] free_count;
  logic         [     ENTRY_W-1:0] free_entry;
  logic         [TARGET_CNT_W-1:0] target_free_count;
  logic                            alloc_valid;
  mshr_alloc_t                     alloc;
  logic                            merge_valid;
  mshr_merge_t                     merge;
  fence_mark_t                     close;
  fence_mark_t                     mark;
  logic                            ar_valid;
  ar_req_t                         ar;
  logic                            ar_ready;
  logic                            fill_valid;
  fill_beat_t                      fill;
  logic                            fill_ready;
  fill_info_t                      fill_info;
  logic                            tag_fill_valid;
  tag_fill_t                       tag_fill;
  logic                            fill_done_valid;
  fill_done_t                      fill_done;
  logic                            walk_valid;
  walk_t                           walk;
  logic                            walk_ready;
  logic                            freed_valid;
  logic         [     ENTRY_W-1:0] freed;

  bzm_mshr u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_lookup           (lookup),
      .o_t2               (t2),
      .o_free_count       (free_count),
      .o_free_entry       (free_entry),
      .o_target_free_count(target_free_count),
      .i_alloc_valid      (alloc_valid),
      .i_alloc            (alloc),
      .i_merge_valid      (merge_valid),
      .i_merge            (merge),
      .i_close            (close),
      .i_mark             (mark),
      .o_ar_valid         (ar_valid),
      .o_ar               (ar),
      .i_ar_ready         (ar_ready),
      .i_fill_valid       (fill_valid),
      .i_fill             (fill),
      .i_fill_ready       (fill_ready),
      .o_fill_info        (fill_info),
      .o_tag_fill_valid   (tag_fill_valid),
      .o_tag_fill         (tag_fill),
      .o_fill_done_valid  (fill_done_valid),
      .o_fill_done        (fill_done),
      .o_walk_valid       (walk_valid),
      .o_walk             (walk),
      .i_walk_ready       (walk_ready),
      .o_freed_valid      (freed_valid),
      .o_freed            (freed)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // REFERENCE MODEL
  bit m_valid[ENTRIES];
  logic [LINE_W-1:0] m_line[ENTRIES];
  bit m_allocating[ENTRIES];
  logic [WAY_W-1:0] m_way[ENTRIES];
  scope_e m_scope[ENTRIES];
  logic [EPOCH_W-1:0] m_epoch[ENTRIES];
  bit m_closed[ENTRIES];
  bit m_superseded[ENTRIES];
  bit m_quiet[ENTRIES];  // the head target is still to be walked without an answer
  logic [SECTORS-1:0] m_fetch[ENTRIES];
  logic [SECTORS-1:0] m_copied[ENTRIES];
  logic [SECTORS-1:0] m_wt[ENTRIES];
  logic [1:0] m_ever_halves[ENTRIES];  // halves of every read target added
  bit m_issued[ENTRIES];
  bit m_filled[ENTRIES];
  bit m_started[ENTRIES];  // a beat has been taken
  bit m_error[ENTRIES];
  bit m_held[ENTRIES];  // handed its write targets over, waits for its successor
  bit m_parked[ENTRIES];  // filled while held
  bit m_chain_error[ENTRIES];
  int m_successor[ENTRIES];
  int m_pick;  // parked entry to push next, or -1
  logic [FENCES-1:0] m_wait[ENTRIES];
  target_t m_targets[ENTRIES][$];
  int m_ar_queue[$];
  int m_walk_queue[$];

  // AXI side: beats still to send per issued entry, and the cycle they may start
  int ax_beats[ENTRIES][$];
  bit ax_active[ENTRIES];
  longint ax_ready_at[ENTRIES];

  // T2 occupant, from the lookup of the previous cycle
  bit t2_valid;
  logic [LINE_W-1:0] t2_line;
  scope_e t2_scope;

  // Pending beat held while the data side is not ready
  bit beat_held;
  fill_beat_t beat;

  // STIMULUS KNOBS
  action_e plan_action;
  mshr_alloc_t plan_alloc;
  mshr_merge_t plan_merge;
  fence_mark_t plan_fence;
  bit plan_lookup_auto;
  lookup_t plan_lookup;
  int ar_ready_pct;
  int fill_pct;
  int fill_ready_pct;
  int walk_ready_pct;
  int error_pct;
  int min_latency;
  int max_latency;
  int lookup_pct;
  int fence_pct;
  int write_pct;
  int alloc_pct;
  bit quiet;  // no new requests, for draining

  // RESULTS
  longint cycle_count;
  int errors;
  int walked_targets;
  int added_targets;
  int allocations;
  int merges;
  int fills;
  int supersedes;
  int superseded_beats;  // beats of superseded entries sent to the fill buffer
  int superseded_walks;  // targets of superseded entries answered from the fill buffer
  int first_beat_supersedes;
  int handovers;
  int redirects;  // held entries moved on to a newer successor
  int resumes;  // held entries pushed to the walk after their fill
  int chain_error_walks;  // write targets answered with a successor's error only
  int own_error_ok_walks;  // handed-over write targets answered OKAY after their entry's error
  int chain_error_reads;  // read targets answered with a successor's error
  int quiet_walks;  // head targets walked without an answer
  int table_bypasses;
  int same_cycle_marks;
  int same_cycle_merges;
  int same_cycle_add_fetch;
  int table_full_cycles;
  bit prev_walk_fire;
  bit prev_walk_last;
  bit prev_walk_queue_ready;
  longint last_ar_fire_cycle;
  longint last_fill_cycle;
  longint last_freed_cycle;

  // Handshakes seen in the current cycle
  bit cur_ar_fire;
  int cur_ar_entry;
  bit cur_beat_fire;
  bit cur_walk_fire;

  function automatic void fail(input string message);
    errors++;
    $error("cycle %0d: %s", cycle_count, message);
  endfunction

  function automatic logic [LINE_W-1:0] pool_line(input int index);
    logic [LINE_W-1:0] line;
    line = '0;
    line[SET_W-1:0] = SET_W'(index % 4);
    line[LINE_W-1:SET_W] = TAG_W'(index / 4) + TAG_W'(32'h1234);
    return line;
  endfunction

  // Every line keeps one way, as in the cache.
  function automatic logic [WAY_W-1:0] line_way(input logic [LINE_W-1:0] line);
    return line[SET_W+WAY_W-1:SET_W] ^ WAY_W'(line[1:0]);
  endfunction

  function automatic int unsigned free_entries();
    int unsigned count;
    count = 0;
    for (int e = 0; e < ENTRIES; e++) count += 32'(!m_valid[e]);
    return count;
  endfunction

  function automatic int unsigned used_slots();
    int unsigned count;
    count = 0;
    for (int e = 0; e < ENTRIES; e++) count += m_targets[e].size();
    return count;
  endfunction

  function automatic bit m_open(input int e);
    return m_valid[e] && !m_closed[e] && !m_superseded[e] && !m_filled[e];
  endfunction

  function automatic bit on_line(input int e, input logic [LINE_W-1:0] line);
    return m_valid[e] && m_line[e] == line;
  endfunction

  function automatic bit merge_ok(input int e);
    return t2_valid && on_line(e, t2_line) && m_open(e) && m_scope[e] >= t2_scope;
  endfunction

  function automatic bit alloc_ok(input int e);
    return t2_valid && on_line(e, t2_line) && m_open(e) && m_allocating[e] && !m_superseded[e];
  endfunction

  // the unfilled allocating entry of a line that is not superseded
  function automatic bit writer_ok(input int e, input logic [LINE_W-1:0] line);
    return on_line(e, line) && m_allocating[e] && !m_superseded[e] && !m_filled[e];
  endfunction

  function automatic int writer_of(input logic [LINE_W-1:0] line);
    for (int e = 0; e < ENTRIES; e++) begin
      if (writer_ok(e, line)) return e;
    end
    return -1;
  endfunction

  function automatic bit pin_ok(input int e);
    return t2_valid && m_valid[e] && m_allocating[e] && line_set(m_line[e]) == line_set(t2_line);
  endfunction

  function automatic logic [SECTORS-1:0] halves_to_sectors(input logic [1:0] halves);
    return {{2{halves[1]}}, {2{halves[0]}}};
  endfunction

  // A write target of a superseded entry takes the successor chain's status alone. A read
  // target takes its entry's, and the chain's when its half holds write-target bytes.
  function automatic bit walk_status(input int e, input target_t target);
    logic [1:0] half;
    if (target.is_write) return m_superseded[e] ? m_chain_error[e] : m_error[e];
    half = '0;
    half[target.half] = 1'b1;
    return m_error[e] || (m_chain_error[e] && (halves_to_sectors(half) & m_wt[e]) != '0);
  endfunction

  function automatic logic [1:0] remaining_halves(input int e);
    logic [1:0] halves;
    halves = '0;
    for (int k = 0; k < m_targets[e].size(); k++) begin
      if (!m_targets[e][k].is_write) halves[m_targets[e][k].half] = 1'b1;
    end
    return halves;
  endfunction

  function automatic bit scope_at_least(input scope_e have, input fence_mark_t fence);
    return fence.all || have >= fence.scope;
  endfunction

  // CHECK OF CAM STAGE 2
  function automatic void check_t2();
    logic [SECTORS-1:0] fill_sectors;
    logic [SECTORS-1:0] read_low;
    logic [SECTORS-1:0] read_high;
    logic [SECTORS-1:0] wt_sectors;
    logic [SECTORS-1:0] copied_sectors;
    logic [WAYS-1:0] pinned;
    bit any_merge;
    bit any_alloc;
    bit any_line;
    bit any_way;
    bit any_pin;
    fill_sectors = '0;
    read_low = '0;
    read_high = '0;
    wt_sectors = '0;
    copied_sectors = '0;
    pinned = '0;
    any_merge = 0;
    any_alloc = 0;
    any_line = 0;
    any_way = 0;
    any_pin = 0;
    for (int e = 0; e < ENTRIES; e++) begin
      any_merge |= merge_ok(e);
      any_alloc |= alloc_ok(e);
      if (pin_ok(e)) begin
        any_pin = 1;
        pinned[m_way[e]] = 1'b1;
      end
      if (t2_valid && on_line(e, t2_line)) begin
        any_line = 1;
        if (m_allocating[e]) any_way = 1;
        if (!m_filled[e]) fill_sectors |= m_fetch[e];
        if (m_allocating[e] && !m_superseded[e]) begin
          read_low |= halves_to_sectors(remaining_halves(e));
          read_high |= halves_to_sectors(m_ever_halves[e]);
        end
        wt_sectors |= m_wt[e];
        if (m_open(e) && !m_allocating[e]) copied_sectors |= m_copied[e];
      end
    end
    if (t2.merge_valid != any_merge)
      fail($sformatf("merge_valid %0b, expected %0b", t2.merge_valid, any_merge));
    if (t2.merge_valid && any_merge) begin
      int e;
      e = int'(t2.merge_entry);
      if (!merge_ok(e)) fail($sformatf("merge_entry %0d is no merge candidate", e));
      else begin
        if (t2.merge_allocating != m_allocating[e]) fail("merge_allocating differs");
        if (t2.merge_issued != m_issued[e]) fail("merge_issued differs");
        if (t2.merge_sectors != (m_allocating[e] ? m_fetch[e] : m_fetch[e] | m_copied[e]))
          fail($sformatf("merge_sectors %b for entry %0d", t2.merge_sectors, e));
      end
    end
    if (t2.alloc_entry_valid != any_alloc)
      fail($sformatf("alloc_entry_valid %0b, expected %0b", t2.alloc_entry_valid, any_alloc));
    if (t2.alloc_entry_valid && any_alloc && !alloc_ok(int'(t2.alloc_entry)))
      fail($sformatf("alloc_entry %0d is not an open allocating entry of the line", t2.alloc_entry
           ));
    if (t2.line_pending != any_line)
      fail($sformatf("line_pending %0b, expected %0b", t2.line_pending, any_line));
    if (t2.line_pending && any_line && !(t2_valid && on_line(int'(t2.line_entry), t2_line)))
      fail($sformatf("line_entry %0d is not on the line", t2.line_entry));
    if (t2.fill_sectors !== fill_sectors)
      fail($sformatf("fill_sectors %b, expected %b", t2.fill_sectors, fill_sectors));
    // Read halves may be kept until the entry is freed, so the answer lies between the
    // halves still to be read and every half ever added.
    if ((t2.read_sectors & read_low) != read_low || (t2.read_sectors & ~read_high) != '0)
      fail($sformatf(
           "read_sectors %b, expected between %b and %b", t2.read_sectors, read_low, read_high));
    if (t2.wt_sectors !== wt_sectors)
      fail($sformatf("wt_sectors %b, expected %b", t2.wt_sectors, wt_sectors));
    if (t2.copied_sectors !== copied_sectors)
      fail($sformatf("copied_sectors %b, expected %b", t2.copied_sectors, copied_sectors));
    if (t2.alloc_pending != any_way)
      fail($sformatf("alloc_pending %0b, expected %0b", t2.alloc_pending, any_way));
    if (any_way && t2.alloc_way != line_way(t2_line)) fail("alloc_way is not the line's way");
    if (t2.pinned_ways !== pinned)
      fail($sformatf("pinned_ways %h, expected %h", t2.pinned_ways, pinned));
    if (any_pin && !pin_ok(int'(t2.pin_entry)))
      fail($sformatf("pin_entry %0d pins nothing in the set", t2.pin_entry));
    begin
      int w;
      w = t2_valid ? writer_of(t2_line) : -1;
      if (t2.writer_valid != (w >= 0))
        fail($sformatf("writer_valid %0b, expected %0b", t2.writer_valid, w >= 0));
      if (t2.writer_valid && w >= 0 && (int'(t2.writer_entry) != w
          || t2.writer_started != m_started[w] || t2.writer_fetch != m_fetch[w]))
        fail($sformatf("writer entry %0d started %0b fetch %b, expected %0d %0b %b",
             t2.writer_entry, t2.writer_started, t2.writer_fetch, w, m_started[w], m_fetch[w]));
    end
  endfunction

  function automatic void check_counts();
    if (32'(free_count) != free_entries())
      fail($sformatf("free_count %0d, expected %0d", free_count, free_entries()));
    if (free_count != 0 && m_valid[free_entry])
      fail($sformatf("free_entry %0d is in use", free_entry));
    if (32'(target_free_count) != TARGETS - used_slots())
      fail($sformatf(
           "target_free_count %0d, expected %0d", target_free_count, TARGETS - used_slots()));
    if (m_ar_queue.size() != 0 && !ar_valid) fail("allocated entry not presented for issue");
    if (ar_valid && (m_ar_queue.size() == 0 || int'(ar.entry) != m_ar_queue[0]))
      fail($sformatf("read presented for entry %0d, not the oldest unissued", ar.entry));
    // One target per cycle while ready stays high.
    if (prev_walk_fire && (!prev_walk_last || prev_walk_queue_ready) && !walk_valid)
      fail("walk bubble with targets waiting");
    if (walk_valid && (m_walk_queue.size() == 0 || int'(walk.entry) != m_walk_queue[0]))
      fail($sformatf("walk of entry %0d out of fill order", walk.entry));
  endfunction

  // T2 DECISION
  function automatic target_t random_target(input bit is_write);
    target_t target;
    target.is_write = is_write;
    target.id = REQ_ID_W'($urandom);
    target.tag = TXN_TAG_W'($urandom);
    target.half = 1'($urandom);
    return target;
  endfunction

  function automatic logic [SECTORS-1:0] nonzero_sectors();
    logic [SECTORS-1:0] sectors;
    sectors = SECTORS'($urandom_range(1, 15));
    return sectors;
  endfunction

  function automatic void random_alloc(output mshr_alloc_t a);
    bit is_write;
    a = '0;
    a.line = t2_line;
    a.allocating = $urandom_range(0, 99) < 70;
    a.way = line_way(t2_line);
    a.scope = scope_e'($urandom_range(0, 2));
    a.epoch = EPOCH_W'($urandom);
    a.closed = $urandom_range(0, 99) < 10;
    a.fetch = nonzero_sectors();
    a.copied = a.allocating ? '0 : SECTORS'($urandom) & ~a.fetch;
    is_write = a.allocating && $urandom_range(0, 99) < 20;
    a.wt_sectors = is_write ? a.fetch & SECTORS'($urandom) : '0;
    if (is_write && a.wt_sectors == '0) a.wt_sectors = a.fetch;
    a.group = GROUP_W'($urandom);
    // An entry whose fill has begun is never superseded, so only a no-allocate
    // entry may join it on the line.
    if (writer_of(t2_line) >= 0 && m_started[writer_of(t2_line)]) begin
      a.allocating = 1'b0;
      a.copied = SECTORS'($urandom) & ~a.fetch;
      is_write = 0;
      a.wt_sectors = '0;
    end
    a.supersede = a.allocating && writer_of(t2_line) >= 0;
    // As in the request pipeline, only a read supersedes, and it takes the line's
    // write-target mask.
    if (a.supersede) begin
      is_write = 0;
      a.wt_sectors = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (on_line(e, t2_line)) a.wt_sectors |= m_wt[e];
      end
    end
    // A write that lets a fill go first is the entry's quiet head target.
    if (a.allocating && !a.supersede && $urandom_range(0, 99) < 10) begin
      is_write = 1;
      a.quiet = 1'b1;
      a.wt_sectors = '0;
    end
    a.target = random_target(is_write);
  endfunction

  function automatic void decide_t2(output action_e action);
    int roll;
    int merge_entry;
    int write_entry;
    action = ACT_NONE;
    if (quiet) return;
    roll = $urandom_range(0, 99);
    if (roll < fence_pct) begin
      action = ACT_FENCE;
      plan_fence.valid = 1'b1;
      plan_fence.scope = scope_e'($urandom_range(0, 2));
      plan_fence.all = $urandom_range(0, 99) < 25;
      plan_fence.slot = FENCE_W'($urandom);
      return;
    end
    if (!t2_valid || target_free_count == 0) return;
    merge_entry = -1;
    write_entry = -1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (merge_ok(e) && !m_closed[e] && (merge_entry < 0 || $urandom_range(0, 1) == 0))
        merge_entry = e;
      if (alloc_ok(e) && (write_entry < 0 || $urandom_range(0, 1) == 0)) write_entry = e;
    end
    roll = $urandom_range(0, 99);
    if (roll < write_pct && write_entry >= 0) begin
      action = ACT_MERGE;
      plan_merge = '0;
      plan_merge.entry = ENTRY_W'(write_entry);
      plan_merge.target = random_target(1'b1);
      plan_merge.wt_sectors = m_fetch[write_entry] & SECTORS'($urandom);
      if (plan_merge.wt_sectors == '0) plan_merge.wt_sectors = m_fetch[write_entry];
    end else if (merge_entry >= 0 && $urandom_range(0, 99) >= alloc_pct) begin
      action = ACT_MERGE;
      plan_merge = '0;
      plan_merge.entry = ENTRY_W'(merge_entry);
      plan_merge.target = random_target(1'b0);
      if (!m_allocating[merge_entry] && !m_issued[merge_entry] && $urandom_range(0, 99) < 30)
        plan_merge.add_fetch = SECTORS'($urandom) & ~m_fetch[merge_entry];
    end else if (free_count != 0) begin
      action = ACT_ALLOC;
      random_alloc(plan_alloc);
    end
  endfunction

  // MODEL UPDATE FOR THE T2 COMMAND
  function automatic void apply_alloc(input int e, input mshr_alloc_t a);
    // a handover holds the line's writer, and entries waiting for it wait for the new one
    if (a.supersede && a.wt_sectors != '0) begin
      int writer;
      writer = writer_of(a.line);
      for (int i = 0; i < ENTRIES; i++) begin
        if (m_valid[i] && m_held[i] && m_successor[i] == writer) begin
          m_successor[i] = e;
          redirects++;
        end
      end
      if (writer >= 0) begin
        m_held[writer] = 1;
        m_successor[writer] = e;
        handovers++;
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (on_line(i, a.line) && m_scope[i] == a.scope) m_closed[i] = 1;
      if (a.supersede && on_line(i, a.line) && m_allocating[i] && !m_filled[i])
        m_superseded[i] = 1;
    end
    m_valid[e] = 1;
    m_line[e] = a.line;
    m_allocating[e] = a.allocating;
    m_way[e] = a.way;
    m_scope[e] = a.scope;
    m_epoch[e] = a.epoch;
    m_closed[e] = a.closed;
    m_superseded[e] = 0;
    m_quiet[e] = a.quiet;
    m_fetch[e] = a.fetch;
    m_copied[e] = a.copied;
    m_wt[e] = a.wt_sectors;
    m_ever_halves[e] = '0;
    if (!a.target.is_write) m_ever_halves[e][a.target.half] = 1'b1;
    m_issued[e] = 0;
    m_filled[e] = 0;
    m_started[e] = 0;
    m_error[e]  = 0;
    m_held[e] = 0;
    m_parked[e] = 0;
    m_chain_error[e] = 0;
    m_wait[e]   = '0;
    m_targets[e].delete();
    m_targets[e].push_back(a.target);
    m_ar_queue.push_back(e);
    allocations++;
    added_targets++;
  endfunction

  function automatic void apply_merge(input mshr_merge_t g);
    int e;
    e = int'(g.entry);
    m_fetch[e] |= g.add_fetch;
    m_wt[e] |= g.wt_sectors;
    if (!g.target.is_write) m_ever_halves[e][g.target.half] = 1'b1;
    m_targets[e].push_back(g.target);
    merges++;
    added_targets++;
  endfunction

  // AXI SIDE
  function automatic void axi_issue(input int e, input logic [SECTORS-1:0] fetch);
    int first;
    int last;
    first = -1;
    last  = -1;
    for (int s = 0; s < SECTORS; s++) begin
      if (fetch[s]) begin
        if (first < 0) first = s;
        last = s;
      end
    end
    ax_beats[e].delete();
    for (int s = first; s <= last; s++) ax_beats[e].push_back(s);
    ax_active[e]   = 1;
    ax_ready_at[e] = cycle_count + longint'($urandom_range(min_latency, max_latency));
  endfunction

  function automatic bit pick_beat();
    int choices[$];
    int e;
    for (int i = 0; i < ENTRIES; i++) begin
      if (ax_active[i] && ax_ready_at[i] <= cycle_count) choices.push_back(i);
    end
    if (choices.size() == 0) return 0;
    e = choices[$urandom_range(0, choices.size()-1)];
    beat = '0;
    beat.entry = ENTRY_W'(e);
    beat.sector = SECTOR_W'(ax_beats[e][0]);
    beat.last = ax_beats[e].size() == 1;
    beat.error = $urandom_range(0, 99) < error_pct;
    beat.data = {8{32'($urandom)}};
    return 1;
  endfunction

  // ONE CYCLE
  task automatic step();
    action_e action;
    lookup_t next_lookup;
    bit walk_queue_ready;
    int fe;

    cycle_count++;
    check_t2();
    check_counts();
    if (used_slots() == TARGETS) table_full_cycles++;

    // T2 command
    if (plan_action == ACT_AUTO) begin
      plan_fence = '0;
      decide_t2(action);
    end else action = plan_action;
    alloc_valid = action == ACT_ALLOC;
    alloc = plan_alloc;
    merge_valid = action == ACT_MERGE;
    merge = plan_merge;
    close = action == ACT_FENCE ? plan_fence : '0;
    mark = action == ACT_FENCE ? plan_fence : '0;

    // next T2 occupant
    if (plan_lookup_auto) begin
      next_lookup = '0;
      next_lookup.valid = !quiet && $urandom_range(0, 99) < lookup_pct;
      next_lookup.line = pool_line($urandom_range(0, LINE_POOL - 1));
      next_lookup.scope = scope_e'($urandom_range(0, 2));
      next_lookup.sectors = nonzero_sectors();
      next_lookup.is_read = 1'b1;
    end else begin
      next_lookup = plan_lookup;
    end
    lookup   = next_lookup;

    // read channel and fill beats
    ar_ready = $urandom_range(0, 99) < ar_ready_pct;
    if (!beat_held) beat_held = $urandom_range(0, 99) < fill_pct && pick_beat();
    fill_valid = beat_held;
    fill = beat;
    fill_ready = $urandom_range(0, 99) < fill_ready_pct;
    walk_ready = $urandom_range(0, 99) < walk_ready_pct;

    #1;
    check_outputs(action);
    walk_queue_ready = m_walk_queue.size() >= 2;

    // model: T2 first, then the fill and walk events of the cycle
    fe = int'(free_entry);
    if (action == ACT_ALLOC) apply_alloc(fe, plan_alloc);
    if (action == ACT_MERGE) apply_merge(plan_merge);
    if (action == ACT_FENCE) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (m_valid[i] && scope_at_least(m_scope[i], plan_fence)) m_closed[i] = 1;
      end
    end
    apply_events(action);

    prev_walk_fire = cur_walk_fire;
    prev_walk_queue_ready = walk_queue_ready;
    t2_valid = next_lookup.valid;
    t2_line = next_lookup.line;
    t2_scope = next_lookup.scope;
    if (cycle_count > longint'(WATCHDOG_CYCLES)) begin
      fail("watchdog expired");
      $fatal(1, "watchdog");
    end
    @(negedge clk);
  endtask

  // Checks of the outputs that depend on this cycle's inputs, against the start-of-cycle model.
  function automatic void check_outputs(input action_e action);
    int e;
    logic [SECTORS-1:0] expect_fetch;
    logic [FENCES-1:0] expect_wait;
    bit superseded_now;
    bit expect_error;
    logic [SECTORS-1:0] expect_dirty;

    // read issue
    cur_ar_fire = ar_valid && ar_ready;
    if (ar_valid && m_ar_queue.size() != 0) begin
      e = m_ar_queue[0];
      expect_fetch = m_fetch[e];
      if (action == ACT_MERGE && int'(plan_merge.entry) == e) begin
        expect_fetch |= plan_merge.add_fetch;
        if (cur_ar_fire && plan_merge.add_fetch != '0) same_cycle_add_fetch++;
      end
      if (ar.line != m_line[e] || ar.fetch != expect_fetch || ar.scope != m_scope[e])
        fail(
            $sformatf(
            "read request for entry %0d: line %h fetch %b scope %0d", e, ar.line, ar.fetch, ar.scope
            ));
    end

    // fill beat, with a supersede of this cycle counted ahead of it
    cur_beat_fire = fill_valid && fill_ready;
    if (fill_valid) begin
      e = int'(fill.entry);
      superseded_now = m_superseded[e] || (action == ACT_ALLOC && plan_alloc.supersede &&
                                           on_line(e, plan_alloc.line) && m_allocating[e]);
      if (fill_info.set != line_set(
              m_line[e]
          ) || fill_info.way != m_way[e] || fill_info.allocating != m_allocating[e] ||
              fill_info.in_fetch != (m_fetch[e][fill.sector] && !(fill.error && m_allocating[e])) ||
              fill_info.superseded != superseded_now)
        fail($sformatf("fill_info for entry %0d sector %0d", e, fill.sector));
      if (cur_beat_fire && m_allocating[e] && superseded_now) superseded_beats++;
      if (cur_beat_fire && !m_started[e] && superseded_now && !m_superseded[e])
        first_beat_supersedes++;
    end
    if (cur_beat_fire && fill.last) begin
      e = int'(fill.entry);
      expect_error = m_error[e] || fill.error;
      // a write target merged in this cycle is part of the fill
      expect_dirty = m_wt[e];
      if (action == ACT_MERGE && int'(plan_merge.entry) == e) expect_dirty |= plan_merge.wt_sectors;
      expect_wait = m_wait[e];
      if (action == ACT_FENCE && scope_at_least(m_scope[e], plan_fence)) begin
        expect_wait[plan_fence.slot] = 1'b1;
        same_cycle_marks++;
      end
      if (action == ACT_MERGE && int'(plan_merge.entry) == e) same_cycle_merges++;
      if (!fill_done_valid || fill_done.entry != fill.entry || fill_done.scope != m_scope[e]
          || fill_done.wait_mask != expect_wait || fill_done.error != expect_error)
        fail($sformatf(
             "fill_done for entry %0d: wait %h error %0b", e, fill_done.wait_mask, fill_done.error
             ));
      if (tag_fill_valid != (m_allocating[e] && !superseded_now))
        fail($sformatf("tag_fill_valid %0b for entry %0d", tag_fill_valid, e));
      if (tag_fill_valid && (tag_fill.set != line_set(
              m_line[e]
          ) || tag_fill.way != m_way[e] || tag_fill.valid != m_fetch[e] ||
              tag_fill.dirty != expect_dirty || tag_fill.poison != (expect_error ? m_fetch[e] : '0) ||
              tag_fill.scope != m_scope[e] || tag_fill.epoch != m_epoch[e]))
        fail($sformatf("tag_fill fields for entry %0d", e));
      if (superseded_now && !m_superseded[e]) supersedes++;
    end else begin
      if (fill_done_valid) fail("fill_done without a last beat");
      if (tag_fill_valid) fail("tag_fill without a last beat");
    end

    // walk
    cur_walk_fire = walk_valid && walk_ready;
    if (walk_valid) begin
      e = int'(walk.entry);
      if (m_walk_queue.size() != 0 && m_walk_queue[0] == e && m_targets[e].size() != 0) begin
        if (walk.target != m_targets[e][0])
          fail($sformatf("walk target of entry %0d out of order", e));
        if (walk.last != (m_targets[e].size() == 1))
          fail($sformatf("walk last %0b for entry %0d", walk.last, e));
        if (walk.from_array != (m_allocating[e] && !m_superseded[e]))
          fail("walk from_array differs");
        if (walk.quiet != m_quiet[e])
          fail($sformatf("walk quiet %0b for entry %0d", walk.quiet, e));
        if (walk_ready && walk.quiet) quiet_walks++;
        if (walk_ready && m_allocating[e] && m_superseded[e] && !walk.from_array)
          superseded_walks++;
        if (walk.set != line_set(m_line[e]) || walk.way != m_way[e] || walk.error != walk_status(e, walk.target))
          fail($sformatf("walk fields for entry %0d", e));
        if (walk_ready && walk.target.is_write && m_chain_error[e] && !m_error[e])
          chain_error_walks++;
        if (walk_ready && walk.target.is_write && m_superseded[e] && m_error[e] && !m_chain_error[e])
          own_error_ok_walks++;
        if (walk_ready && !walk.target.is_write && m_chain_error[e] && !m_error[e] && walk.error)
          chain_error_reads++;
      end else begin
        fail($sformatf("walk of entry %0d, which has no target waiting", e));
      end
    end
    prev_walk_last = walk_valid && walk.last;
    if (walk_valid && u_dut.table_bypass_r) table_bypasses++;
    if (freed_valid != (cur_walk_fire && walk.last)) fail("freed pulse without the last target");
    if (freed_valid && freed != walk.entry) fail("freed names another entry");
  endfunction

  // A push to the walk releases the entry that waits for the pushed one.
  function automatic void push_walk(input int e);
    m_walk_queue.push_back(e);
    for (int i = 0; i < ENTRIES; i++) begin
      if (m_valid[i] && m_held[i] && m_successor[i] == e) begin
        m_held[i] = 0;
        m_chain_error[i] = m_error[e] || m_chain_error[e];
      end
    end
  endfunction

  function automatic void apply_events(input action_e action);
    int e;
    int pick_next;
    // the next pick: the lowest parked entry no longer held, other than the current pick
    pick_next = -1;
    for (int i = 0; i < ENTRIES; i++) begin
      if (pick_next < 0 && m_valid[i] && m_parked[i] && !m_held[i] && i != m_pick) pick_next = i;
    end
    if (action == ACT_FENCE) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (m_valid[i] && !m_filled[i] && scope_at_least(m_scope[i], plan_fence))
          m_wait[i][plan_fence.slot] = 1'b1;
      end
    end
    if (cur_ar_fire && m_ar_queue.size() != 0) begin
      e = m_ar_queue.pop_front();
      m_issued[e] = 1;
      axi_issue(e, ar.fetch);
      last_ar_fire_cycle = cycle_count;
    end
    if (cur_beat_fire) begin
      e = int'(fill.entry);
      m_started[e] = 1;
      void'(ax_beats[e].pop_front());
      if (fill.error) m_error[e] = 1;
      if (fill.last) begin
        m_filled[e]  = 1;
        ax_active[e] = 0;
        if (m_held[e]) m_parked[e] = 1;
        else push_walk(e);
        fills++;
        last_fill_cycle = cycle_count;
      end
      beat_held = 0;
    end
    // a cycle without a last beat pushes the parked entry picked in the cycle before
    if (m_pick >= 0 && !(cur_beat_fire && fill.last)) begin
      m_parked[m_pick] = 0;
      push_walk(m_pick);
      resumes++;
      m_pick = pick_next;
    end else if (m_pick < 0) begin
      m_pick = pick_next;
    end
    if (cur_walk_fire && m_walk_queue.size() != 0) begin
      e = int'(walk.entry);
      void'(m_targets[e].pop_front());
      m_quiet[e] = 0;
      walked_targets++;
      if (m_targets[e].size() == 0) begin
        m_valid[e] = 0;
        void'(m_walk_queue.pop_front());
        last_freed_cycle = cycle_count;
      end
    end
  endfunction

  // RESET
  task automatic reset_all(input int cycles);
    rst_n = 1'b0;
    lookup = '0;
    alloc_valid = 1'b0;
    merge_valid = 1'b0;
    close = '0;
    mark = '0;
    ar_ready = 1'b0;
    fill_valid = 1'b0;
    fill_ready = 1'b0;
    walk_ready = 1'b0;
    alloc = '0;
    merge = '0;
    fill = '0;
    repeat (cycles) @(negedge clk);
    // targets held at reset are dropped with their entries
    added_targets -= used_slots();
    for (int e = 0; e < ENTRIES; e++) begin
      m_valid[e] = 0;
      m_held[e] = 0;
      m_parked[e] = 0;
      m_targets[e].delete();
      ax_beats[e].delete();
      ax_active[e] = 0;
    end
    m_ar_queue.delete();
    m_walk_queue.delete();
    m_pick = -1;
    beat_held = 0;
    t2_valid = 0;
    prev_walk_fire = 0;
    prev_walk_last = 0;
    prev_walk_queue_ready = 0;
    rst_n = 1'b1;
  endtask

  task automatic set_auto();
    plan_action = ACT_AUTO;
    plan_lookup_auto = 1;
    ar_ready_pct = 80;
    fill_pct = 60;
    fill_ready_pct = 85;
    walk_ready_pct = 80;
    error_pct = 3;
    min_latency = 2;
    max_latency = 60;
    lookup_pct = 90;
    fence_pct = 4;
    write_pct = 10;
    alloc_pct = 30;
    quiet = 0;
  endtask

  task automatic drain();
    int guard;
    quiet = 1;
    plan_action = ACT_AUTO;
    plan_lookup_auto = 1;
    ar_ready_pct = 100;
    fill_pct = 100;
    fill_ready_pct = 100;
    walk_ready_pct = 100;
    min_latency = 0;
    max_latency = 2;
    guard = 0;
    while ((free_entries() != ENTRIES || m_ar_queue.size() != 0) && guard < 4000) begin
      step();
      guard++;
    end
    step();
    if (free_entries() != ENTRIES) fail("entries left after the drain");
    if (32'(free_count) != ENTRIES) fail($sformatf("free_count %0d after the drain", free_count));
    if (32'(target_free_count) != TARGETS)
      fail($sformatf("target_free_count %0d after the drain", target_free_count));
  endtask

  // DIRECTED HELPERS
  // Drive one T2 command on the line looked up in the previous step.
  task automatic t2_lookup(input logic [LINE_W-1:0] line, input scope_e scope);
    plan_lookup = '0;
    plan_lookup.valid = 1'b1;
    plan_lookup.line = line;
    plan_lookup.scope = scope;
    plan_lookup.sectors = 4'b0001;
    plan_lookup.is_read = 1'b1;
    plan_lookup_auto = 0;
  endtask

  function automatic mshr_alloc_t make_alloc(input logic [LINE_W-1:0] line, input bit allocating,
                                             input scope_e scope, input logic [SECTORS-1:0] fetch);
    mshr_alloc_t a;
    a = '0;
    a.line = line;
    a.allocating = allocating;
    a.way = line_way(line);
    a.scope = scope;
    a.epoch = EPOCH_W'(16'h55);
    a.fetch = fetch;
    a.target = random_target(1'b0);
    a.supersede = allocating && writer_of(line) >= 0;
    return a;
  endfunction

  task automatic quiet_knobs();
    plan_action = ACT_NONE;
    plan_lookup_auto = 0;
    plan_lookup = '0;
    ar_ready_pct = 100;
    fill_pct = 0;
    fill_ready_pct = 100;
    walk_ready_pct = 100;
    error_pct = 0;
    min_latency = 0;
    max_latency = 0;
    quiet = 0;
  endtask

  task automatic idle(input int cycles);
    plan_action = ACT_NONE;
    repeat (cycles) step();
  endtask

  // Budgets of one entry with one target: issue, fill, walk, free and reuse.
  task automatic test_budgets();
    logic [LINE_W-1:0] line;
    longint alloc_cycle;
    longint fill_cycle;
    int e;
    quiet_knobs();
    line = pool_line(0);
    t2_lookup(line, SCOPE_DEVICE);
    step();
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b1, SCOPE_DEVICE, 4'b0011);
    plan_lookup = '0;
    e = int'(free_entry);
    step();
    alloc_cycle = cycle_count;
    plan_action = ACT_NONE;
    while (!m_issued[e] && cycle_count < alloc_cycle + 10) step();
    if (last_ar_fire_cycle - alloc_cycle > 2)
      fail($sformatf("allocation to read issue took %0d cycles", last_ar_fire_cycle - alloc_cycle));
    min_latency = 0;
    max_latency = 0;
    fill_pct = 100;
    while (!m_filled[e] && cycle_count < alloc_cycle + 20) step();
    fill_cycle = cycle_count;
    fill_pct   = 0;
    while (m_valid[e] && cycle_count < fill_cycle + 20) step();
    if (last_freed_cycle - fill_cycle > 5)
      fail($sformatf("last beat to free took %0d cycles", last_freed_cycle - fill_cycle));
    // the freed entry is offered again in the next cycle
    step();
    if (free_entry != ENTRY_W'(e) || free_count != ENTRY_CNT_W'(ENTRIES))
      fail("freed entry not offered for reuse");
    $display("budgets: issue %0d cycles, last beat to free %0d cycles",
             last_ar_fire_cycle - alloc_cycle, last_freed_cycle - fill_cycle);
  endtask

  // Sixteen targets on one entry, walked one per cycle, with an SLVERR beat.
  task automatic test_error_walk();
    logic [LINE_W-1:0] line;
    int e;
    int first_walk;
    int walk_cycles;
    quiet_knobs();
    ar_ready_pct = 0;
    line = pool_line(5);
    t2_lookup(line, SCOPE_SYSTEM);
    step();
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b1, SCOPE_SYSTEM, 4'b1111);
    e = int'(free_entry);
    step();
    for (int k = 0; k < 15; k++) begin
      plan_action = ACT_MERGE;
      plan_merge = '0;
      plan_merge.entry = ENTRY_W'(e);
      plan_merge.target = random_target(1'b0);
      step();
    end
    plan_action = ACT_NONE;
    plan_lookup = '0;
    ar_ready_pct = 100;
    error_pct = 100;
    fill_pct = 100;
    while (!m_filled[e]) step();
    fill_pct = 0;
    error_pct = 0;
    first_walk = -1;
    walk_cycles = 0;
    while (m_valid[e]) begin
      step();
      if (walk_valid && first_walk < 0) first_walk = int'(cycle_count);
      walk_cycles += 32'(walk_valid);
    end
    if (walk_cycles != 16) fail($sformatf("sixteen targets took %0d walk cycles", walk_cycles));
  endtask

  // An acquire marks an entry in the cycle of its last beat; a merge lands in that cycle too.
  task automatic test_same_cycle();
    logic [LINE_W-1:0] line;
    int e;
    quiet_knobs();
    line = pool_line(2);
    t2_lookup(line, SCOPE_DIE);
    step();
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b0, SCOPE_DEVICE, 4'b0001);
    e = int'(free_entry);
    step();
    plan_action = ACT_NONE;
    step();
    step();
    // mark in the cycle of the last beat
    min_latency = 0;
    max_latency = 0;
    fill_pct = 100;
    plan_action = ACT_FENCE;
    plan_fence = '0;
    plan_fence.valid = 1'b1;
    plan_fence.scope = SCOPE_DIE;
    plan_fence.slot = FENCE_W'(3);
    while (!m_filled[e]) step();
    fill_pct = 0;
    idle(6);

    // merge in the cycle of the last beat, and add_fetch in the cycle of issue
    t2_lookup(line, SCOPE_DIE);
    step();
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b0, SCOPE_SYSTEM, 4'b0001);
    e = int'(free_entry);
    ar_ready_pct = 0;
    step();
    ar_ready_pct = 100;
    plan_action = ACT_MERGE;
    plan_merge = '0;
    plan_merge.entry = ENTRY_W'(e);
    plan_merge.target = random_target(1'b0);
    plan_merge.add_fetch = 4'b1000;
    step();
    fill_pct = 100;
    plan_merge.add_fetch = '0;
    while (!m_filled[e]) begin
      plan_action = ACT_MERGE;
      plan_merge.target = random_target(1'b0);
      step();
    end
    plan_action = ACT_NONE;
    fill_pct = 0;
    idle(10);
  endtask

  // Superseding: the older entry is marked and closed at T2, its beats go to the fill
  // buffer, its walk reads the fill buffer, and the newer entry owns the line.
  task automatic test_supersede();
    logic [LINE_W-1:0] line;
    int first;
    int second;
    int beats_before;
    int walks_before;
    quiet_knobs();
    line = pool_line(7);
    t2_lookup(line, SCOPE_DIE);
    step();
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b1, SCOPE_DIE, 4'b0111);
    first = int'(free_entry);
    step();
    if (!t2.merge_valid || int'(t2.merge_entry) != first || !t2.writer_valid
        || int'(t2.writer_entry) != first)
      fail("new entry is not the merge candidate and writer of its line");
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b1, SCOPE_DEVICE, 4'b1111);
    if (!plan_alloc.supersede) fail("second allocating entry without supersede");
    second = int'(free_entry);
    step();
    if (!m_superseded[first]) fail("older entry not superseded");

    // a DIE read now finds only the newer entry, and no write target joins the older one
    plan_action = ACT_NONE;
    step();
    if (!t2.merge_valid || int'(t2.merge_entry) != second)
      fail($sformatf("merge candidate %0d after the supersede, expected %0d", t2.merge_entry,
                     second));
    if (!t2.alloc_entry_valid || int'(t2.alloc_entry) != second)
      fail("write-target entry is not the newer one");
    if (!t2.writer_valid || int'(t2.writer_entry) != second || t2.writer_fetch != 4'b1111)
      fail("writer is not the newer entry");
    plan_action = ACT_MERGE;
    plan_merge = '0;
    plan_merge.entry = ENTRY_W'(second);
    plan_merge.target = random_target(1'b0);
    step();
    plan_action = ACT_NONE;
    plan_lookup = '0;

    // the older fill goes to the fill buffer only and its targets are answered from there
    beats_before = superseded_beats;
    walks_before = superseded_walks;
    min_latency = 0;
    max_latency = 0;
    fill_pct = 100;
    idle(20);
    fill_pct = 0;
    if (superseded_beats - beats_before != 3)
      fail($sformatf("%0d beats of the superseded entry went to the fill buffer, expected 3",
                     superseded_beats - beats_before));
    if (superseded_walks - walks_before != 1)
      fail("superseded entry not answered from the fill buffer");
    if (m_valid[first] || m_valid[second]) fail("superseded line not drained");

    // supersede in the cycle of the older entry's only beat
    t2_lookup(line, SCOPE_DIE);
    step();
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b1, SCOPE_DIE, 4'b0001);
    first = int'(free_entry);
    step();
    plan_action = ACT_NONE;
    step();
    step();
    fill_pct = 100;
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b1, SCOPE_SYSTEM, 4'b1111);
    step();
    plan_action = ACT_NONE;
    plan_lookup = '0;
    idle(20);

    // supersede in the cycle of the first of two beats, which goes to the fill buffer
    fill_pct = 0;
    t2_lookup(line, SCOPE_DIE);
    step();
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b1, SCOPE_DIE, 4'b0011);
    first = int'(free_entry);
    step();
    plan_action = ACT_NONE;
    step();
    step();
    beats_before = superseded_beats;
    fill_pct = 100;
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b1, SCOPE_DEVICE, 4'b1111);
    step();
    plan_action = ACT_NONE;
    plan_lookup = '0;
    idle(20);
    if (superseded_beats - beats_before != 2)
      fail("first beat in the supersede cycle not sent to the fill buffer");

    // once a beat has arrived, the entry reports its fill as started
    fill_pct = 0;
    t2_lookup(line, SCOPE_DIE);
    step();
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b1, SCOPE_DIE, 4'b1111);
    first = int'(free_entry);
    step();
    plan_action = ACT_NONE;
    step();
    step();
    fill_pct = 100;
    t2_lookup(line, SCOPE_DEVICE);
    step();
    fill_pct = 0;
    plan_lookup = '0;
    if (!m_started[first] || !t2.writer_valid || int'(t2.writer_entry) != first
        || !t2.writer_started)
      fail("beat in the lookup's T1 cycle not seen as a started fill");
    fill_pct = 100;
    idle(20);
    fill_pct = 0;
  endtask

  // A merge into a single-target entry in its last-beat cycle, with the walk idle, makes
  // the walk read the target slot that the registered merge writes in the same cycle.
  task automatic test_merge_last_beat();
    logic [LINE_W-1:0] line;
    int e;
    int bypasses_before;
    quiet_knobs();
    line = pool_line(9);
    t2_lookup(line, SCOPE_DEVICE);
    step();
    plan_action = ACT_ALLOC;
    plan_alloc = make_alloc(line, 1'b1, SCOPE_DEVICE, 4'b0100);
    e = int'(free_entry);
    step();
    plan_action = ACT_NONE;
    while (!m_issued[e]) step();
    step();
    if (m_walk_queue.size() != 0 || walk_valid) fail("walk not idle before the last beat");
    bypasses_before = table_bypasses;
    fill_pct = 100;
    plan_action = ACT_MERGE;
    plan_merge = '0;
    plan_merge.entry = ENTRY_W'(e);
    plan_merge.target = random_target(1'b0);
    step();
    if (!m_filled[e]) fail("last beat not taken in the merge cycle");
    plan_action = ACT_NONE;
    plan_lookup = '0;
    fill_pct = 0;
    idle(8);
    if (table_bypasses == bypasses_before) fail("target table read bypass not exercised");
    if (m_valid[e]) fail("entry with a last-beat merge not freed");
  endtask

  // Fill the target table with entries still free, then drain it.
  task automatic test_table_full();
    int per_entry;
    int added;
    quiet_knobs();
    ar_ready_pct = 100;
    fill_pct = 0;
    per_entry = 16;
    added = 0;
    for (int n = 0; n < TARGETS / per_entry; n++) begin
      logic [LINE_W-1:0] line;
      int e;
      line = pool_line(n % LINE_POOL);
      line[LINE_W-1] = 1'b1;
      line[LINE_W-2-:8] = 8'(n);
      t2_lookup(line, SCOPE_DIE);
      plan_action = ACT_NONE;
      step();
      plan_action = ACT_ALLOC;
      plan_alloc = make_alloc(line, 1'b0, SCOPE_DIE, 4'b0001);
      e = int'(free_entry);
      plan_lookup = '0;
      step();
      added++;
      for (int k = 1; k < per_entry; k++) begin
        plan_action = ACT_MERGE;
        plan_merge = '0;
        plan_merge.entry = ENTRY_W'(e);
        plan_merge.target = random_target(1'b0);
        step();
        added++;
      end
    end
    plan_action = ACT_NONE;
    step();
    if (target_free_count != 0)
      fail($sformatf("target table not full: %0d free", target_free_count));
    if (free_count == 0) fail("no entry free with a full target table");
    drain();
  endtask

  // Reset in mid-traffic, then a lookup in the first cycle after it.
  task automatic test_reset_mid_traffic();
    set_auto();
    repeat (300) step();
    reset_all(3);
    quiet_knobs();
    t2_lookup(pool_line(1), SCOPE_DEVICE);
    step();
    plan_action = ACT_ALLOC;
    plan_alloc  = make_alloc(pool_line(1), 1'b1, SCOPE_DEVICE, 4'b0011);
    plan_lookup = '0;
    step();
    plan_action = ACT_NONE;
    fill_pct = 100;
    idle(10);
    if (free_entries() != ENTRIES) fail("access after reset did not complete");
  endtask

  // MAIN
  initial begin
    cycle_count = 0;
    errors = 0;
    walked_targets = 0;
    added_targets = 0;
    allocations = 0;
    merges = 0;
    fills = 0;
    supersedes = 0;
    superseded_beats = 0;
    superseded_walks = 0;
    first_beat_supersedes = 0;
    handovers = 0;
    redirects = 0;
    resumes = 0;
    chain_error_walks = 0;
    own_error_ok_walks = 0;
    chain_error_reads = 0;
    quiet_walks = 0;
    table_bypasses = 0;
    same_cycle_marks = 0;
    same_cycle_merges = 0;
    same_cycle_add_fetch = 0;
    table_full_cycles = 0;
    set_auto();
    reset_all(4);

    test_budgets();
    test_error_walk();
    test_same_cycle();
    test_supersede();
    test_merge_last_beat();
    test_table_full();
    test_reset_mid_traffic();

    set_auto();
    repeat (RANDOM_CYCLES / 2) step();
    // hot lines and slow fills fill the entries and the table
    max_latency = 300;
    alloc_pct   = 10;
    repeat (RANDOM_CYCLES / 2) step();
    drain();

    $display("allocations %0d merges %0d fills %0d targets added %0d walked %0d", allocations,
             merges, fills, added_targets, walked_targets);
    $display("supersedes %0d same-cycle marks %0d merges %0d add_fetch %0d table-full cycles %0d",
             supersedes, same_cycle_marks, same_cycle_merges, same_cycle_add_fetch,
             table_full_cycles);
    $display("superseded beats %0d walks %0d, first-beat supersedes %0d, table bypasses %0d",
             superseded_beats, superseded_walks, first_beat_supersedes, table_bypasses);
    $display("handovers %0d, redirects %0d, held entries walked after their fill %0d, chain-error write targets %0d",
             handovers, redirects, resumes, chain_error_walks);
    $display("handed-over write targets answered OKAY after their entry's error %0d, chain-error read targets %0d",
             own_error_ok_walks, chain_error_reads);
    if (walked_targets != added_targets) fail("targets added and answered differ");
    if (handovers == 0) fail("no write-target handover was exercised");
    if (resumes == 0) fail("no held entry was parked and released");
    if (own_error_ok_walks == 0) fail("no handed-over write target outlived its entry's fill error");
    if (chain_error_reads == 0) fail("no read target took a successor's error");
    $display("quiet head targets walked %0d", quiet_walks);
    if (quiet_walks == 0) fail("no quiet head target was walked");
    if (same_cycle_marks == 0) fail("no mark in a last-beat cycle was exercised");
    if (same_cycle_merges == 0) fail("no merge in a last-beat cycle was exercised");
    if (same_cycle_add_fetch == 0) fail("no add_fetch at issue was exercised");
    if (supersedes == 0) fail("no supersede in a last-beat cycle was exercised");
    if (first_beat_supersedes == 0) fail("no supersede in a first-beat cycle was exercised");
    if (table_full_cycles == 0) fail("the target table never filled");
    if (errors == 0) $display("PASS: 1 passed, 0 failed");
    else $display("FAIL: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
