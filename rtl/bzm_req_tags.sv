// Way-sliced tag array with registered writes, write forwarding and the clear walk.
module bzm_req_tags
  import bzm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CLEAR WALK
    output logic             o_walk_done,
    output logic             o_walk_valid,
    output logic [SET_W-1:0] o_walk_set,

    // LOOKUP
    input  logic                   i_read_valid,
    input  logic       [SET_W-1:0] i_read_set,
    input  logic       [SET_W-1:0] i_t1_set,
    output tag_entry_t [ WAYS-1:0] o_t1_entries,

    // UPDATES OF THIS CYCLE
    input  tag_ways_write_t i_t2_write,
    input  tag_write_t      i_fill_write,
    output logic            o_hold
);

  function automatic tag_entry_t apply_write(input tag_entry_t entry, input tag_entry_t data,
                                             input tag_entry_t mask);
    return tag_entry_t'((entry & ~mask) | (data & mask));
  endfunction

  // Bits the newer write leaves alone keep the older write's data.
  function automatic tag_write_t combine_writes(
      input tag_entry_t older_data, input tag_entry_t older_mask, input tag_write_t newer);
    tag_write_t result;
    result      = newer;
    result.data = apply_write(older_data, newer.data, newer.mask);
    result.mask = tag_entry_t'(older_mask | newer.mask);
    return result;
  endfunction

  function automatic tag_ways_write_t widen(input tag_write_t write);
    tag_ways_write_t result;
    result.valid = write.valid;
    result.ways  = WAYS'(write.valid) << write.way;
    result.set   = write.set;
    result.data  = write.data;
    result.mask  = write.mask;
    return result;
  endfunction

  function automatic logic hits_entry(input logic valid, input logic [WAY_W-1:0] write_way,
                                      input logic [SET_W-1:0] write_set,
                                      input logic [WAY_W-1:0] way, input logic [SET_W-1:0] set);
    return valid && write_way == way && write_set == set;
  endfunction

  function automatic logic hits_ways(input logic valid, input logic [WAYS-1:0] write_ways,
                                     input logic [SET_W-1:0] write_set, input logic [WAY_W-1:0] way,
                                     input logic [SET_W-1:0] set);
    return valid && write_ways[way] && write_set == set;
  endfunction

  // The way slices and the set that a pending write claims
  typedef struct packed {
    logic             valid;
    logic [WAYS-1:0]  ways;
    logic [SET_W-1:0] set;
  } claim_t;

  function automatic claim_t claim_of(input logic valid, input logic [WAYS-1:0] ways,
                                      input logic [SET_W-1:0] set);
    claim_t claim;
    claim.valid = valid;
    claim.ways  = ways;
    claim.set   = set;
    return claim;
  endfunction

  // PENDING WRITES
  // Every update is written one cycle after it is made. Updates of one cycle to one
  // way slice and two sets cannot both be written, so the fill is deferred in
  // deferred_r and T2 is held for one cycle to keep a third writer out. A T2 write
  // may cover several ways of its set (a set visit). The deferred fill is kept with
  // its way decoded, because the hold that it raises gates every T2 command.
  tag_ways_write_t deferred_r;
  tag_ways_write_t t2_pending_r;
  tag_write_t      fill_pending_r;
  tag_ways_write_t written_a_r;  // writes of the previous cycle
  tag_write_t      written_b_r;
  tag_ways_write_t older;
  tag_ways_write_t write_a;
  tag_write_t      write_b;
  tag_ways_write_t deferred_nxt;
  logic            same_way;
  logic            same_set;

  // The hold gates every T2 command, so it reads copies of the claims alone. The
  // selects and forwards of the pending writes have large fan-outs and would
  // otherwise sit on its path. A deferred fill and a T2 write are never pending
  // together, so the hold is the OR of their two collisions.
  (* keep *) claim_t deferred_claim_r;
  (* keep *) claim_t t2_claim_r;
  (* keep *) claim_t fill_claim_r;
  logic              deferred_collides;
  logic              t2_collides;

  // The older write is selected in quarters, each by its own copy of the deferred
  // fill's valid, because the select reaches every bit of both write ports.
  localparam int unsigned SELECT_COPIES = 4;
  localparam int unsigned WRITE_W = $bits(tag_ways_write_t);

  (* keep *) logic [SELECT_COPIES-1:0] deferred_select_r;
  logic [WRITE_W-1:0] older_bits;

  for (genvar g = 0; g < SELECT_COPIES; g++) begin : g_older
    localparam int unsigned LOW = g * WRITE_W / SELECT_COPIES;
    localparam int unsigned HIGH = (g + 1) * WRITE_W / SELECT_COPIES;

    assign older_bits[HIGH-1:LOW] = deferred_select_r[g] ? deferred_r[HIGH-1:LOW]
                                                         : t2_pending_r[HIGH-1:LOW];
  end

  always_comb begin
    older        = tag_ways_write_t'(older_bits);
    same_way     = older.valid && fill_pending_r.valid && older.ways[fill_pending_r.way];
    same_set     = older.set == fill_pending_r.set;

    write_a      = older;
    write_b      = fill_pending_r;
    deferred_nxt = '0;
    if (same_way && same_set) begin
      write_a.ways[fill_pending_r.way] = 1'b0;
      write_b = combine_writes(older.data, older.mask, fill_pending_r);
    end else if (same_way) begin
      write_b      = '0;
      deferred_nxt = widen(fill_pending_r);
    end
  end

  // CLEAR WALK
  logic [SET_W-1:0] walk_set_r;
  logic             walk_done_r;

  assign deferred_collides = deferred_claim_r.valid && |(deferred_claim_r.ways & fill_claim_r.ways)
                             && deferred_claim_r.set != fill_claim_r.set;
  assign t2_collides       = t2_claim_r.valid && |(t2_claim_r.ways & fill_claim_r.ways)
                             && t2_claim_r.set != fill_claim_r.set;

  assign o_hold = fill_claim_r.valid && (deferred_collides || t2_collides);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deferred_r       <= '0;
      t2_pending_r     <= '0;
      fill_pending_r   <= '0;
      written_a_r      <= '0;
      written_b_r      <= '0;
      deferred_claim_r <= '0;
      t2_claim_r       <= '0;
      fill_claim_r     <= '0;
      deferred_select_r <= '0;
    end else begin
      deferred_r       <= deferred_nxt;
      t2_pending_r     <= i_t2_write;
      fill_pending_r   <= i_fill_write;
      written_a_r      <= write_a;
      written_b_r      <= write_b;
      deferred_claim_r <= claim_of(deferred_nxt.valid, deferred_nxt.ways, deferred_nxt.set);
      deferred_select_r <= {SELECT_COPIES{deferred_nxt.valid}};
      t2_claim_r       <= claim_of(i_t2_write.valid, i_t2_write.ways, i_t2_write.set);
      fill_claim_r     <= claim_of(i_fill_write.valid, WAYS'(1) << i_fill_write.way,
                                   i_fill_write.set);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_set_r  <= '0;
      walk_done_r <= 1'b0;
    end else if (!walk_done_r) begin
      walk_set_r <= walk_set_r + 1'b1;
      if (walk_set_r == SET_W'(SETS - 1)) begin
        walk_done_r <= 1'b1;
      end
    end
  end

  assign o_walk_done  = walk_done_r;
  assign o_walk_valid = i_rst_n && !walk_done_r;
  assign o_walk_set   = walk_set_r;

  // WAY SLICES
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic                   write_enable;
    logic       [SET_W-1:0] write_set;
    tag_entry_t             write_data;
    tag_entry_t             write_mask;
    tag_entry_t             read_data;
    tag_entry_t             forwarded;

    always_comb begin
      write_enable = i_rst_n;
      write_set    = walk_set_r;
      write_data   = '0;
      write_mask   = '1;
      if (walk_done_r) begin
        write_enable = 1'b0;
        if (write_a.valid && write_a.ways[way]) begin
          write_enable = 1'b1;
          write_set    = write_a.set;
          write_data   = write_a.data;
          write_mask   = write_a.mask;
        end else if (write_b.valid && write_b.way == WAY_W'(way)) begin
          write_enable = 1'b1;
          write_set    = write_b.set;
          write_data   = write_b.data;
          write_mask   = write_b.mask;
        end
      end
    end

    bzm_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH($bits(tag_entry_t))
    ) u_slice (
        .i_clk  (i_clk),
        .i_re   (i_read_valid && i_rst_n),
        .i_raddr(i_read_set),
        .o_rdata(read_data),
        .i_we   (write_enable),
        .i_waddr(write_set),
        .i_wdata(write_data),
        .i_wmask(write_mask)
    );

    // The read missed the writes of its own cycle and every write still pending.
    always_comb begin
      forwarded = read_data;
      if (hits_ways(
              written_a_r.valid, written_a_r.ways, written_a_r.set, WAY_W'(way), i_t1_set
          )) begin
        forwarded = apply_write(forwarded, written_a_r.data, written_a_r.mask);
      end
      if (hits_entry(
              written_b_r.valid, written_b_r.way, written_b_r.set, WAY_W'(way), i_t1_set
          )) begin
        forwarded = apply_write(forwarded, written_b_r.data, written_b_r.mask);
      end
      if (hits_ways(deferred_r.valid, deferred_r.ways, deferred_r.set, WAY_W'(way), i_t1_set)) begin
        forwarded = apply_write(forwarded, deferred_r.data, deferred_r.mask);
      end
      if (hits_ways(
              t2_pending_r.valid, t2_pending_r.ways, t2_pending_r.set, WAY_W'(way), i_t1_set
          )) begin
        forwarded = apply_write(forwarded, t2_pending_r.data, t2_pending_r.mask);
      end
      if (hits_entry(
              fill_pending_r.valid, fill_pending_r.way, fill_pending_r.set, WAY_W'(way), i_t1_set
          )) begin
        forwarded = apply_write(forwarded, fill_pending_r.data, fill_pending_r.mask);
      end
    end

    assign o_t1_entries[way] = forwarded;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_slice_single_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_a.valid && write_b.valid |-> !write_a.ways[write_b.way])
  else $error("bzm_req_tags: two writes to one way slice");
  a_deferred_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deferred_r.valid |-> !t2_pending_r.valid)
  else $error("bzm_req_tags: deferred fill and a T2 write pending together");
  a_deferred_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    deferred_select_r == {SELECT_COPIES{deferred_r.valid}})
  else $error("bzm_req_tags: copies of the deferred fill's valid differ");
  a_hold_claims :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold == (same_way && !same_set))
  else $error("bzm_req_tags: hold from the claim copies differs from the pending writes");
  a_held_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold |-> !i_t2_write.valid)
  else $error("bzm_req_tags: T2 wrote while held for a slice collision");
  a_no_update_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !walk_done_r |-> !i_t2_write.valid && !i_fill_write.valid && !i_read_valid)
  else $error("bzm_req_tags: access during the clear walk");
  a_walk_completes :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> ##SETS walk_done_r)
  else $error("bzm_req_tags: clear walk did not finish in %0d cycles", SETS);
`endif

endmodule
