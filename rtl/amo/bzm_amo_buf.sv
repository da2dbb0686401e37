// Chunk buffer of the atomic unit, with 32 chunks, byte dirty bits and their fetches, writes and frees.
module bzm_amo_buf
  import bzm_amo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // LOCAL ATOMICS FROM I2
    input  logic      i_op_valid,
    output logic      o_op_ready,
    input  local_op_t i_op,

    // STATE FOR THE CONFLICT CHECK
    output buf_tag_t [BUF_ENTRIES-1:0] o_tags,
    output logic     [BUF_ENTRIES-1:0] o_wake,
    output logic     [BUF_ENTRIES-1:0] o_fail,

    // COMMANDS FROM I2
    input  logic               i_alloc_valid,
    input  chunk_t             i_alloc_chunk,
    input  logic               i_alloc_wb,
    output logic               o_alloc_ok,
    output logic   [BUF_W-1:0] o_alloc_entry,
    input  logic               i_clean_valid,
    input  logic   [BUF_W-1:0] i_clean_entry,
    input  logic               i_free_valid,
    input  logic   [BUF_W-1:0] i_free_entry,

    // ALU
    output logic       o_alu_valid,
    input  logic       i_alu_ready,
    output alu_op_t    o_alu,
    input  logic       i_alu_wr_valid,
    input  alu_write_t i_alu_wr,

    // FETCH AND WRITE THROUGH THE SLICE
    output logic        o_fetch_valid,
    input  logic        i_fetch_ready,
    output fetch_t      o_fetch,
    input  logic        i_fill_valid,
    output logic        o_fill_ready,
    input  fill_t       i_fill,
    output logic        o_write_valid,
    input  logic        i_write_ready,
    output write_t      o_write,
    input  logic        i_write_done_valid,
    input  write_done_t i_write_done,

    // FAR ENGINE
    input  logic             i_evict_valid,
    output logic             o_evict_ready,
    input  logic [BUF_W-1:0] i_evict_entry,
    output logic             o_evict_done_valid,
    output logic [BUF_W-1:0] o_evict_done_entry,

    // RELEASE PART, ACQUIRE PART AND REGISTERS
    input  logic             i_flush_valid,
    output logic             o_flush_ready,
    output logic             o_flush_done,
    input  logic             i_acq_clean,
    input  logic [AGE_W-1:0] i_age_limit,
    input  logic             i_leave_wb,
    input  logic             i_region_change,
    output logic             o_flush_busy,

    // EVENTS
    output logic o_evt_local,
    output logic o_evt_fetch_error
);

  localparam int unsigned BUSY_W = 3;  // operations in L1, L2 and the ALU
  localparam int unsigned WRITES_MAX = 3;

  // OUT OF RESET
  // The readies stay low from the first reset edge through cycle 0.
  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // ENTRY STATE
  logic [BUF_ENTRIES-1:0] valid_r;
  chunk_t [BUF_ENTRIES-1:0] chunk_r;
  logic [BUF_ENTRIES-1:0] fetching_r;
  logic [BUF_ENTRIES-1:0] fetch_wait_r;  // allocated, fetch not yet offered
  logic [BUF_ENTRIES-1:0] wb_r;
  logic [BUF_ENTRIES-1:0][MASK_W-1:0] dirty_r;
  logic [BUF_ENTRIES-1:0][BUSY_W-1:0] busy_r;
  logic [BUF_ENTRIES-1:0][BUF_WRITES_W-1:0] writes_r;
  logic [BUF_ENTRIES-1:0][AGE_W-1:0] age_r;
  logic [BUF_ENTRIES-1:0] aged_r;  // dirty for the age limit
  logic [BUF_ENTRIES-1:0] clean_req_r;  // a plain request waits for the bytes
  logic [BUF_ENTRIES-1:0] flush_mark_r;  // release part
  logic [BUF_ENTRIES-1:0] leave_mark_r;  // region leaving write-back

  logic [BUF_ENTRIES-1:0] valid_nxt;
  logic [BUF_ENTRIES-1:0] fetching_nxt;
  logic [BUF_ENTRIES-1:0] fetch_wait_nxt;
  logic [BUF_ENTRIES-1:0] wb_nxt;
  logic [BUF_ENTRIES-1:0][MASK_W-1:0] dirty_nxt;
  logic [BUF_ENTRIES-1:0][BUSY_W-1:0] busy_nxt;
  logic [BUF_ENTRIES-1:0][BUF_WRITES_W-1:0] writes_nxt;
  logic [BUF_ENTRIES-1:0][AGE_W-1:0] age_nxt;
  logic [BUF_ENTRIES-1:0] clean_req_nxt;
  logic [BUF_ENTRIES-1:0] flush_mark_nxt;
  logic [BUF_ENTRIES-1:0] leave_mark_nxt;

  // STATE SUMMARIES
  logic [BUF_ENTRIES-1:0] dirty_any;
  logic [BUF_ENTRIES-1:0] busy_any;
  logic [BUF_ENTRIES-1:0] writing_any;
  logic [BUF_ENTRIES-1:0] held;  // far engine eviction
  logic [BUF_ENTRIES-1:0] quiet;  // nothing dirty, in flight or unanswered
  logic [BUF_ENTRIES-1:0] clean_idle;
  logic [BUF_ENTRIES-1:0] dirty_idle;
  logic [BUF_ENTRIES-1:0] writable;
  logic [BUF_ENTRIES-1:0] aged;
  logic [BUF_ENTRIES-1:0] urgent;
  logic [BUF_ENTRIES-1:0] room;
  logic clean_soon;

  // EVENTS OF THE CYCLE, ONE BIT PER ENTRY
  logic [BUF_ENTRIES-1:0] ev_alloc;
  logic [BUF_ENTRIES-1:0] ev_op;
  logic [BUF_ENTRIES-1:0] ev_result;
  logic [BUF_ENTRIES-1:0] ev_fill;
  logic [BUF_ENTRIES-1:0] ev_fail;
  logic [BUF_ENTRIES-1:0] ev_copy;
  logic [BUF_ENTRIES-1:0] ev_written;
  logic [BUF_ENTRIES-1:0] ev_clean;
  logic [BUF_ENTRIES-1:0] ev_free_cmd;
  logic [BUF_ENTRIES-1:0] ev_acq_free;
  logic [BUF_ENTRIES-1:0] ev_evict_free;
  logic [BUF_ENTRIES-1:0] ev_free;

  // ALLOCATION AND WRITE CHOICE
  logic alloc_found;
  logic [BUF_W-1:0] alloc_entry;
  logic pick_found;
  logic [BUF_W-1:0] pick_entry;

  // L1 AND L2
  logic l1_valid_r;
  local_op_t l1_r;
  logic l2_valid_r;
  local_op_t l2_r;
  logic l2_free;
  logic l1_read;
  logic op_take;

  // RAM PORTS
  logic ram_re;
  logic [BUF_W-1:0] ram_raddr;
  logic [CHUNK_BITS-1:0] ram_rdata;
  logic ram_we;
  logic [BUF_W-1:0] ram_waddr;
  logic [CHUNK_BITS-1:0] ram_wdata;
  logic [CHUNK_BITS-1:0] ram_wmask;
  logic fill_take;
  logic fill_write;
  logic fill_starved_r;

  // WRITE CHOICE, COPY AND WRITE REGISTER
  logic copy_want;
  logic copy_first;
  logic copy_go;
  logic copy_starved_r;
  logic copy_valid_r;
  logic write_valid_r;
  write_t write_r;

  // FETCH REGISTER
  logic fetch_valid_r;
  fetch_t fetch_r;
  logic fetch_room;
  logic [BUF_ENTRIES-1:0] fetch_next;

  // EVICTION AND FLUSHES
  logic evict_active_r;
  logic [BUF_W-1:0] evict_entry_r;
  logic evict_done_r;
  logic flush_active_r;
  logic flush_take;

  function automatic logic [CHUNK_BITS-1:0] bits_of(input logic [MASK_W-1:0] bytes);
    logic [CHUNK_BITS-1:0] bits;
    for (int b = 0; b < MASK_W; b++) begin
      bits[8*b+:8] = {8{bytes[b]}};
    end
    return bits;
  endfunction

  // STATE SUMMARIES
  always_comb begin
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      dirty_any[e] = |dirty_r[e];
      busy_any[e] = busy_r[e] != '0;
      writing_any[e] = writes_r[e] != '0;
      held[e] = evict_active_r && evict_entry_r == BUF_W'(e);
      quiet[e] = !fetching_r[e] && !dirty_any[e] && !busy_any[e] && !writing_any[e];
      clean_idle[e] = valid_r[e] && quiet[e] && !held[e];
      writable[e]    = valid_r[e] && !fetching_r[e] && dirty_any[e] &&
                       writes_r[e] != BUF_WRITES_W'(WRITES_MAX);
      dirty_idle[e] = writable[e] && !busy_any[e] && !held[e];
      aged[e] = writable[e] && aged_r[e] && age_r[e] != '0;
      urgent[e] = writable[e] && (clean_req_r[e] || held[e] || flush_mark_r[e] || leave_mark_r[e]);
    end
  end

  assign clean_soon = |(valid_r & ~fetching_r & ~dirty_any & ~busy_any & writing_any & ~held);

  // ALLOCATION ORDER AND CHOICES
  bzm_amo_buf_pick u_pick (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (valid_r),
      .i_clean_idle (clean_idle),
      .i_dirty_idle (dirty_idle),
      .i_clean_soon (clean_soon),
      .i_alloc      (i_alloc_valid),
      .o_alloc_found(alloc_found),
      .o_alloc_entry(alloc_entry),
      .i_urgent     (urgent),
      .i_lazy       (aged),
      .i_copy       (copy_go),
      .i_copy_entry (pick_entry),
      .o_room       (room),
      .o_write_found(pick_found),
      .o_write_entry(pick_entry)
  );

  // The choice was made from the state of the cycle before, so it is checked again
  // against the state now.
  assign o_alloc_ok    = alloc_found && (!valid_r[alloc_entry] || clean_idle[alloc_entry]);
  assign o_alloc_entry = alloc_entry;

  // READ PORT
  // L1 reads the chunk one cycle before L2, so the ALU gets the RAM output as old.
  // A copy for a write takes the port when L1 has nothing to read, or after it has
  // waited one cycle, so hot atomics cannot starve the writes.
  assign l2_free       = !l2_valid_r || i_alu_ready;
  assign copy_want     = pick_found && writable[pick_entry] && !copy_valid_r && !write_valid_r;
  assign copy_first    = copy_want && copy_starved_r;
  assign l1_read       = l1_valid_r && l2_free && !copy_first;
  assign copy_go       = copy_want && l2_free && !l1_read;
  assign o_op_ready    = run_r && (!l1_valid_r || l1_read) && !fill_starved_r;
  assign op_take       = i_op_valid && o_op_ready;

  assign ram_re        = l1_read || copy_go;
  assign ram_raddr     = l1_read ? l1_r.entry : pick_entry;

  // WRITE PORT
  // Results go first. A fill that waited a cycle stops new operations until a result
  // slot is empty.
  assign o_fill_ready  = run_r && (i_fill.error || !i_alu_wr_valid);
  assign fill_take     = i_fill_valid && o_fill_ready;
  assign fill_write    = fill_take && !i_fill.error;

  always_comb begin
    ram_we    = i_alu_wr_valid || fill_write;
    ram_waddr = i_alu_wr.entry;
    ram_wdata = i_alu_wr.data;
    ram_wmask = bits_of(i_alu_wr.mask);
    if (!i_alu_wr_valid) begin
      ram_waddr = i_fill.entry;
      ram_wdata = i_fill.data;
      ram_wmask = '1;
    end
  end

  bzm_ram_1r1w #(
      .DEPTH(BUF_ENTRIES),
      .WIDTH(CHUNK_BITS)
  ) u_data (
      .i_clk  (i_clk),
      .i_re   (ram_re),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata),
      .i_we   (ram_we),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_wmask(ram_wmask)
  );

  // L1 AND L2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      l1_valid_r <= 1'b0;
      l2_valid_r <= 1'b0;
    end else begin
      if (op_take) begin
        l1_valid_r <= 1'b1;
      end else if (l1_read) begin
        l1_valid_r <= 1'b0;
      end
      if (l1_read) begin
        l2_valid_r <= 1'b1;
      end else if (i_alu_ready) begin
        l2_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_take) begin
      l1_r <= i_op;
    end
    if (l1_read) begin
      l2_r <= l1_r;
    end
  end

  // Results written from the cycle of the L1 read on are not in old. The ALU forwards them.
  always_comb begin
    o_alu          = '0;
    o_alu.entry    = l2_r.entry;
    o_alu.mask     = l2_r.req.mask;
    o_alu.amo_op   = amo_op_e'(l2_r.req.amo_op);
    o_alu.amo_type = amo_type_e'(l2_r.req.amo_type);
    o_alu.reduce   = l2_r.req.op == REQ_REDUCE;
    o_alu.operand  = l2_r.req.data;
    o_alu.cmp      = l2_r.req.cmp;
    o_alu.old      = ram_rdata;
    o_alu.id       = l2_r.req.id;
    o_alu.tag      = l2_r.req.tag;
    o_alu.acquire  = l2_r.req.sem == SEM_ACQUIRE || l2_r.req.sem == SEM_ACQ_REL;
    o_alu.scope    = l2_r.req.scope;
  end
  assign o_alu_valid = l2_valid_r;

  // EVENTS OF THE CYCLE
  always_comb begin
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      ev_alloc[e]      = i_alloc_valid && alloc_entry == BUF_W'(e);
      ev_op[e]         = op_take && i_op.entry == BUF_W'(e);
      ev_result[e]     = i_alu_wr_valid && i_alu_wr.entry == BUF_W'(e);
      ev_fill[e]       = fill_take && i_fill.entry == BUF_W'(e);
      ev_fail[e]       = ev_fill[e] && i_fill.error;
      ev_copy[e]       = copy_go && pick_entry == BUF_W'(e);
      ev_written[e]    = i_write_done_valid && i_write_done.entry == BUF_W'(e);
      ev_clean[e]      = i_clean_valid && i_clean_entry == BUF_W'(e);
      ev_free_cmd[e]   = i_free_valid && i_free_entry == BUF_W'(e);
      // An entry that takes an operation or an allocation in this cycle stays.
      ev_acq_free[e]   = i_acq_clean && clean_idle[e] && !wb_r[e] && !ev_op[e] && !ev_alloc[e];
      ev_evict_free[e] = held[e] && valid_r[e] && quiet[e] && !ev_op[e];
      ev_free[e]       = ev_free_cmd[e] || ev_acq_free[e] || ev_evict_free[e] || ev_fail[e];
    end
  end

  // NEXT ENTRY STATE
  always_comb begin
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      valid_nxt[e]    = (valid_r[e] && !ev_free[e]) || ev_alloc[e];
      fetching_nxt[e] = (fetching_r[e] && !ev_fill[e]) || ev_alloc[e];
      wb_nxt[e]       = (ev_alloc[e] ? i_alloc_wb : wb_r[e]) && !i_region_change;
      dirty_nxt[e]    = ev_copy[e] ? '0 : dirty_r[e];
      if (ev_result[e]) begin
        dirty_nxt[e] = dirty_nxt[e] | i_alu_wr.mask;
      end
      if (!valid_nxt[e] || ev_alloc[e]) begin
        dirty_nxt[e] = '0;
      end
      busy_nxt[e]   = busy_r[e] + BUSY_W'(ev_op[e]) - BUSY_W'(ev_result[e]);
      writes_nxt[e] = writes_r[e] + BUF_WRITES_W'(ev_copy[e]) - BUF_WRITES_W'(ev_written[e]);
      // Age counts from the first cycle that shows dirty bytes.
      if (!dirty_any[e] || ev_copy[e]) begin
        age_nxt[e] = '0;
      end else if (age_r[e] != '1) begin
        age_nxt[e] = age_r[e] + AGE_W'(1);
      end else begin
        age_nxt[e] = age_r[e];
      end
      clean_req_nxt[e] = (clean_req_r[e] || ev_clean[e]) && !ev_copy[e] &&
                         dirty_nxt[e] != '0 && valid_nxt[e];
      flush_mark_nxt[e] = flush_mark_r[e] && valid_nxt[e] && !(quiet[e] && !ev_op[e]);
      if (flush_take && valid_r[e] && !wb_r[e] &&
          (dirty_any[e] || busy_any[e] || writing_any[e] || ev_op[e])) begin
        flush_mark_nxt[e] = 1'b1;
      end
      leave_mark_nxt[e] = leave_mark_r[e] && valid_nxt[e] && !(quiet[e] && !ev_op[e]);
      if (i_leave_wb && valid_r[e] && (dirty_any[e] || busy_any[e] || writing_any[e] ||
                                        ev_op[e])) begin
        leave_mark_nxt[e] = 1'b1;
      end
    end
  end

  // WAKE-UPS
  // Any fall of fetching, dirty, busy or writing, or a free, can end a wait in I2.
  // The pulses are registered, so they come in the first cycle whose tags show the
  // change, and a request held on the old tags is still waiting to take them.
  logic [BUF_ENTRIES-1:0] wake_nxt;
  logic [BUF_ENTRIES-1:0] wake_r;
  logic [BUF_ENTRIES-1:0] fail_r;

  // They are formed from the events rather than the next state to keep the input paths
  // short. A wake that ends no wait only costs I2 a retry.
  always_comb begin
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      wake_nxt[e] = valid_r[e] &&
                    (ev_free[e] || ev_fill[e] || ev_copy[e] ||
                     (busy_r[e] == BUSY_W'(1) && ev_result[e]) ||
                     (writes_r[e] == BUF_WRITES_W'(1) && ev_written[e]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_r <= '0;
      fail_r <= '0;
    end else begin
      wake_r <= wake_nxt;
      fail_r <= ev_fail;
    end
  end

  assign o_wake = wake_r;
  assign o_fail = fail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      fetching_r   <= '0;
      fetch_wait_r <= '0;
      wb_r         <= '0;
      dirty_r      <= '0;
      busy_r       <= '0;
      writes_r     <= '0;
      age_r        <= '0;
      aged_r       <= '0;
      clean_req_r  <= '0;
      flush_mark_r <= '0;
      leave_mark_r <= '0;
    end else begin
      valid_r      <= valid_nxt;
      fetching_r   <= fetching_nxt;
      fetch_wait_r <= fetch_wait_nxt;
      wb_r         <= wb_nxt;
      dirty_r      <= dirty_nxt;
      busy_r       <= busy_nxt;
      writes_r     <= writes_nxt;
      age_r        <= age_nxt;
      clean_req_r  <= clean_req_nxt;
      // The limit compare is registered, so the write choice starts from flops. It
      // lags the age by a cycle, and an age just cleared by a copy masks it.
      for (int e = 0; e < BUF_ENTRIES; e++) begin
        aged_r[e] <= i_age_limit != '0 && age_r[e] >= i_age_limit;
      end
      flush_mark_r <= flush_mark_nxt;
      leave_mark_r <= leave_mark_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc_valid) begin
      chunk_r[alloc_entry] <= i_alloc_chunk;
    end
  end

  for (genvar e = 0; e < BUF_ENTRIES; e++) begin : g_tag
    assign o_tags[e].valid    = valid_r[e];
    assign o_tags[e].chunk    = chunk_r[e];
    assign o_tags[e].fetching = fetching_r[e];
    assign o_tags[e].dirty    = dirty_any[e];
    assign o_tags[e].busy     = busy_any[e];
    assign o_tags[e].writing  = writing_any[e];
  end

  // FETCH REGISTER
  // Allocations wait in fetch_wait_r only while the register is taken. An allocation
  // that finds it free goes straight in.
  assign fetch_room = !fetch_valid_r || i_fetch_ready;
  assign fetch_next = fetch_wait_r & (~fetch_wait_r + BUF_ENTRIES'(1));

  always_comb begin
    fetch_wait_nxt = fetch_wait_r;
    if (fetch_room && |fetch_wait_r) begin
      fetch_wait_nxt = fetch_wait_r & ~fetch_next;
      if (i_alloc_valid) begin
        fetch_wait_nxt[alloc_entry] = 1'b1;
      end
    end else if (!fetch_room && i_alloc_valid) begin
      fetch_wait_nxt[alloc_entry] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else if (fetch_room) begin
      fetch_valid_r <= |fetch_wait_r || i_alloc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_room) begin
      if (|fetch_wait_r) begin
        for (int e = 0; e < BUF_ENTRIES; e++) begin
          if (fetch_next[e]) begin
            fetch_r.entry <= BUF_W'(e);
            fetch_r.chunk <= chunk_r[e];
          end
        end
      end else begin
        fetch_r.entry <= alloc_entry;
        fetch_r.chunk <= i_alloc_chunk;
      end
    end
  end

  assign o_fetch_valid = fetch_valid_r;
  assign o_fetch       = fetch_r;

  // FILL STARVATION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_starved_r <= 1'b0;
    end else begin
      fill_starved_r <= i_fill_valid && !o_fill_ready;
    end
  end

  // WRITE PATH
  // The copy clears the dirty bits in the cycle it reads the RAM, and the RAM output
  // is taken into the write register in the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_starved_r <= 1'b0;
      copy_valid_r   <= 1'b0;
      write_valid_r  <= 1'b0;
    end else begin
      copy_starved_r <= copy_want && !copy_go;
      copy_valid_r   <= copy_go;
      if (copy_valid_r) begin
        write_valid_r <= 1'b1;
      end else if (i_write_ready) begin
        write_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (copy_go) begin
      write_r.entry <= pick_entry;
      write_r.chunk <= chunk_r[pick_entry];
      write_r.mask  <= dirty_r[pick_entry];
    end
    if (copy_valid_r) begin
      write_r.data <= ram_rdata;
    end
  end

  assign o_write_valid = write_valid_r;
  assign o_write       = write_r;

  // EVICTION FOR THE FAR ENGINE
  // The entry is written and freed once its fetch and operations are done. An entry
  // that was already freed is answered at once.
  assign o_evict_ready = run_r && !evict_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evict_active_r <= 1'b0;
      evict_done_r   <= 1'b0;
    end else begin
      evict_done_r <= evict_active_r && (!valid_r[evict_entry_r] || ev_evict_free[evict_entry_r]);
      if (i_evict_valid && o_evict_ready) begin
        evict_active_r <= 1'b1;
      end else if (evict_active_r &&
                   (!valid_r[evict_entry_r] || ev_evict_free[evict_entry_r])) begin
        evict_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_evict_valid && o_evict_ready) begin
      evict_entry_r <= i_evict_entry;
    end
  end

  assign o_evict_done_valid = evict_done_r;
  assign o_evict_done_entry = evict_entry_r;

  // RELEASE FLUSH
  assign o_flush_ready = run_r && !flush_active_r;
  assign flush_take    = i_flush_valid && o_flush_ready;
  assign o_flush_done  = flush_active_r && flush_mark_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_active_r <= 1'b0;
    end else if (flush_take) begin
      flush_active_r <= 1'b1;
    end else if (o_flush_done) begin
      flush_active_r <= 1'b0;
    end
  end

  assign o_flush_busy = i_leave_wb || leave_mark_r != '0;

  // A failed write of the unit is reported by the slice on the unit's next release.
  logic unused_write_error;
  assign unused_write_error = i_write_done.error;

  // EVENTS
  assign o_evt_local        = i_alu_wr_valid;
  assign o_evt_fetch_error  = fill_take && i_fill.error;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [BUF_ENTRIES-1:0] twin;

  always_comb begin
    twin = '0;
    for (int i = 0; i < BUF_ENTRIES; i++) begin
      for (int j = i + 1; j < BUF_ENTRIES; j++) begin
        if (valid_r[i] && valid_r[j] && chunk_r[i] == chunk_r[j]) begin
          twin[i] = 1'b1;
        end
      end
    end
  end

  a_one_entry_per_chunk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) twin == '0)
  else $error("bzm_amo_buf: two entries hold one chunk");

  a_state_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (~valid_r & (fetching_r | dirty_any | busy_any | writing_any | fetch_wait_r |
                 flush_mark_r | leave_mark_r)) == '0)
  else $error("bzm_amo_buf: a free entry holds state");

  a_state_fetching :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fetching_r & (dirty_any | busy_any | writing_any)) == '0)
  else $error("bzm_amo_buf: a fetching entry is dirty, busy or writing");

  a_fetch_wait_fetching :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fetch_wait_r & ~fetching_r) == '0)
  else $error("bzm_amo_buf: fetch waits for an entry that is not fetching");

  a_op_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    op_take |-> valid_r[i_op.entry] && !fetching_r[i_op.entry] &&
      chunk_r[i_op.entry] == i_op.req.chunk && busy_r[i_op.entry] != '1)
  else $error("bzm_amo_buf: operation for an entry that does not hold its chunk");

  a_result_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alu_wr_valid |-> valid_r[i_alu_wr.entry] && busy_any[i_alu_wr.entry])
  else $error("bzm_amo_buf: result for an entry with no operation in flight");

  a_fill_fetching :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid |-> fetching_r[i_fill.entry] && !fetch_wait_r[i_fill.entry] &&
      !(fetch_valid_r && fetch_r.entry == i_fill.entry))
  else $error("bzm_amo_buf: fill for an entry whose fetch was not sent");

  a_written_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_done_valid |-> writing_any[i_write_done.entry])
  else $error("bzm_amo_buf: write answer for an entry with no write in flight");

  a_alloc_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_alloc_ok)
  else $error("bzm_amo_buf: allocation while no entry can be allocated");

  a_free_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> !valid_r[i_free_entry] || clean_idle[i_free_entry])
  else $error("bzm_amo_buf: free of an entry with dirty bytes or work in flight");

  a_free_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ev_free & ~ev_fail & (busy_any | writing_any | dirty_any | ev_op)) == '0)
  else $error("bzm_amo_buf: entry freed with work in flight");

  a_writes_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    copy_go |-> writes_r[pick_entry] != BUF_WRITES_W'(WRITES_MAX))
  else $error("bzm_amo_buf: fourth write of one entry");

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(l1_read && copy_go))
  else $error("bzm_amo_buf: L1 and a copy share the read port");

  a_write_copy_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write_valid |-> o_write.mask != '0)
  else $error("bzm_amo_buf: write without dirty bytes");

  a_alu_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alu_valid && !i_alu_ready |=> o_alu_valid && $stable(
      o_alu
  ))
  else $error("bzm_amo_buf: ALU operation changed before it was taken");

  a_fetch_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fetch_valid && !i_fetch_ready |=> o_fetch_valid && $stable(
      o_fetch
  ))
  else $error("bzm_amo_buf: fetch changed before it was taken");

  a_write_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_write_valid && !i_write_ready |=> o_write_valid && $stable(
      o_write
  ))
  else $error("bzm_amo_buf: write changed before it was taken");

  a_fill_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_valid && !o_fill_ready |=> i_fill_valid && $stable(
      i_fill
  ))
  else $error("bzm_amo_buf: fill withdrawn before it was taken");

  a_evict_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evict_valid && !o_evict_ready |=> i_evict_valid && $stable(
      i_evict_entry
  ))
  else $error("bzm_amo_buf: eviction withdrawn before it was taken");

  a_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush_valid && !o_flush_ready |=> i_flush_valid)
  else $error("bzm_amo_buf: flush withdrawn before it was taken");

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_fetch_valid && !o_write_valid && !o_alu_valid &&
    !o_alloc_ok && o_wake == '0 && o_fail == '0)
  else $error("bzm_amo_buf: a valid leaves reset high");

  a_no_ready_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_op_ready && !o_fill_ready && !o_evict_ready &&
    !o_flush_ready)
  else $error("bzm_amo_buf: a ready is high in the cycle after a reset cycle");

  c_write_while_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) copy_go && busy_any[pick_entry]);
  c_room_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) copy_go && room[pick_entry]);
  c_three_writes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    writes_r[pick_entry] == BUF_WRITES_W'(WRITES_MAX - 1) && copy_go);
`endif

endmodule
