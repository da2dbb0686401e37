// Allocation order, victim choice and the choice of the next write of the chunk buffer.
module bzm_amo_buf_pick
  import bzm_amo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ENTRY STATE
    input logic [BUF_ENTRIES-1:0] i_valid,
    input logic [BUF_ENTRIES-1:0] i_clean_idle,  // valid, clean, no operation or write, not held
    input logic [BUF_ENTRIES-1:0] i_dirty_idle,  // dirty, no operation in flight, room for a write
    input logic                   i_clean_soon,  // a clean idle entry waits for a write answer

    // ALLOCATION
    input  logic             i_alloc,
    output logic             o_alloc_found,
    output logic [BUF_W-1:0] o_alloc_entry,

    // WRITES
    input  logic [BUF_ENTRIES-1:0] i_urgent,       // writes that a request waits for
    input  logic [BUF_ENTRIES-1:0] i_lazy,         // age limit
    input  logic                   i_copy,
    input  logic [      BUF_W-1:0] i_copy_entry,
    output logic [BUF_ENTRIES-1:0] o_room,
    output logic                   o_write_found,
    output logic [      BUF_W-1:0] o_write_entry
);

  // ORDER OF ALLOCATION
  logic [BUF_ENTRIES-1:0] older_r[BUF_ENTRIES];  // bit j set when entry j is older than entry i

  logic [BUF_ENTRIES-1:0] alloc_onehot;
  logic [BUF_ENTRIES-1:0] free_all;
  logic [BUF_ENTRIES-1:0] free_excl;
  logic [BUF_ENTRIES-1:0] clean_all;
  logic [BUF_ENTRIES-1:0] clean_excl;
  logic [BUF_ENTRIES-1:0] victim_all;
  logic [BUF_ENTRIES-1:0] victim_excl;
  logic [BUF_ENTRIES-1:0] room_oldest;
  logic room_needed;
  logic [BUF_ENTRIES-1:0] room_r;

  logic alloc_found_r;
  logic [BUF_W-1:0] alloc_entry_r;
  logic write_found_r;
  logic [BUF_W-1:0] write_entry_r;
  logic [BUF_W-1:0] write_ptr_r;

  logic [BUF_ENTRIES-1:0] write_set;
  logic [BUF_ENTRIES-1:0] write_upper;
  logic [BUF_ENTRIES-1:0] write_onehot;

  function automatic logic [BUF_ENTRIES-1:0] lowest(input logic [BUF_ENTRIES-1:0] set);
    return set & (~set + BUF_ENTRIES'(1));
  endfunction

  function automatic logic [BUF_W-1:0] encode(input logic [BUF_ENTRIES-1:0] onehot);
    logic [BUF_W-1:0] index;
    index = '0;
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      if (onehot[e]) begin
        index = index | BUF_W'(e);
      end
    end
    return index;
  endfunction

  // Entries of one set that no other entry of the set is older than.
  function automatic logic [BUF_ENTRIES-1:0] oldest(
      input logic [BUF_ENTRIES-1:0] set, input logic [BUF_ENTRIES-1:0] older[BUF_ENTRIES]);
    logic [BUF_ENTRIES-1:0] result;
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      result[e] = set[e] && (set & older[e]) == '0;
    end
    return lowest(result);
  endfunction

  // VICTIM CHOICE
  // Two choices are formed from the registered state, one of them without the entry
  // offered now, so an allocation in this cycle does not cost the next cycle its entry.
  assign alloc_onehot = BUF_ENTRIES'(1) << alloc_entry_r;
  assign free_all     = ~i_valid;
  assign free_excl    = free_all & ~alloc_onehot;
  assign clean_all    = i_clean_idle;
  assign clean_excl   = i_clean_idle & ~alloc_onehot;
  assign victim_all   = |free_all ? lowest(free_all) : oldest(clean_all, older_r);
  assign victim_excl  = |free_excl ? lowest(free_excl) : oldest(clean_excl, older_r);

  // ROOM
  // With no entry to allocate, the oldest dirty entry without operations is written.
  // The choice is registered to keep the order search out of the write choice. A
  // choice one cycle old costs at most one early write.
  assign room_needed  = !(|free_all) && !(|clean_all) && !i_clean_soon;
  assign room_oldest  = oldest(i_dirty_idle, older_r);
  assign o_room       = room_r & i_dirty_idle;

  // WRITE CHOICE
  // Round robin from the entry after the last write, writes that a request waits for first.
  assign write_set    = |i_urgent ? i_urgent : (i_lazy | o_room);
  assign write_upper  = write_set & ~((BUF_ENTRIES'(1) << write_ptr_r) - BUF_ENTRIES'(1));
  assign write_onehot = |write_upper ? lowest(write_upper) : lowest(write_set);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_found_r <= 1'b0;
      alloc_entry_r <= '0;
      write_found_r <= 1'b0;
      write_entry_r <= '0;
      write_ptr_r   <= '0;
      room_r        <= '0;
    end else begin
      room_r <= room_needed ? room_oldest : '0;
      if (i_alloc) begin
        alloc_found_r <= |victim_excl;
        alloc_entry_r <= encode(victim_excl);
      end else begin
        alloc_found_r <= |victim_all;
        alloc_entry_r <= encode(victim_all);
      end
      write_found_r <= |write_set;
      write_entry_r <= encode(write_onehot);
      if (i_copy) begin
        write_ptr_r <= i_copy_entry + BUF_W'(1);
      end
    end
  end

  // The order needs no reset, because a row is written at each allocation and only rows of
  // allocated entries are read.
  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      for (int e = 0; e < BUF_ENTRIES; e++) begin
        older_r[e][alloc_entry_r] <= 1'b0;
      end
      older_r[alloc_entry_r] <= i_valid & ~alloc_onehot;
    end
  end

  assign o_alloc_found = alloc_found_r;
  assign o_alloc_entry = alloc_entry_r;
  assign o_write_found = write_found_r;
  assign o_write_entry = write_entry_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_victim_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      victim_all
  ) && $onehot0(
      victim_excl
  ))
  else $error("bzm_amo_buf_pick: two victims chosen");

  a_victim_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (victim_all & ~(free_all | clean_all)) == '0)
  else $error("bzm_amo_buf_pick: victim neither free nor clean and idle");

  a_room_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) room_needed && |i_dirty_idle |-> |room_oldest)
  else $error("bzm_amo_buf_pick: no oldest dirty entry among candidates");

  a_write_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(write_onehot))
  else $error("bzm_amo_buf_pick: two writes chosen");
`endif

endmodule
