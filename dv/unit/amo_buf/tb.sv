// Chunk buffer testbench with directed sequences and random traffic against models of I2, the ALU and the slice.
module tb;
  import bzm_amo_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned CHUNKS = 48;  // more chunks than entries, so victims are taken
  localparam chunk_t BASE_CHUNK = CHUNK_W'(42'h123_4560_0000);
  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned HOT_CYCLES = 4000;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned HOT_TARGET_PERMILLE = 950;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  // DUT PORTS
  logic                          op_valid;
  logic                          op_ready;
  local_op_t                     op;
  buf_tag_t    [BUF_ENTRIES-1:0] tags;
  logic        [BUF_ENTRIES-1:0] wake;
  logic        [BUF_ENTRIES-1:0] fail;
  logic                          alloc_valid;
  chunk_t                        alloc_chunk;
  logic                          alloc_wb;
  logic                          alloc_ok;
  logic        [      BUF_W-1:0] alloc_entry;
  logic                          clean_valid;
  logic        [      BUF_W-1:0] clean_entry;
  logic                          free_valid;
  logic        [      BUF_W-1:0] free_entry;
  logic                          alu_valid;
  logic                          alu_ready;
  alu_op_t                       alu;
  logic                          alu_wr_valid;
  alu_write_t                    alu_wr;
  logic                          fetch_valid;
  logic                          fetch_ready;
  fetch_t                        fetch;
  logic                          fill_valid;
  logic                          fill_ready;
  fill_t                         fill;
  logic                          write_valid;
  logic                          write_ready;
  write_t                        write;
  logic                          write_done_valid;
  write_done_t                   write_done;
  logic                          evict_valid;
  logic                          evict_ready;
  logic        [      BUF_W-1:0] evict_entry;
  logic                          evict_done_valid;
  logic        [      BUF_W-1:0] evict_done_entry;
  logic                          flush_valid;
  logic                          flush_ready;
  logic                          flush_done;
  logic                          acq_clean;
  logic        [      AGE_W-1:0] age_limit;
  logic                          leave_wb;
  logic                          region_change;
  logic                          flush_busy;
  logic                          evt_local;
  logic                          evt_fetch_error;

  bzm_amo_buf u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_op_valid        (op_valid),
      .o_op_ready        (op_ready),
      .i_op              (op),
      .o_tags            (tags),
      .o_wake            (wake),
      .o_fail            (fail),
      .i_alloc_valid     (alloc_valid),
      .i_alloc_chunk     (alloc_chunk),
      .i_alloc_wb        (alloc_wb),
      .o_alloc_ok        (alloc_ok),
      .o_alloc_entry     (alloc_entry),
      .i_clean_valid     (clean_valid),
      .i_clean_entry     (clean_entry),
      .i_free_valid      (free_valid),
      .i_free_entry      (free_entry),
      .o_alu_valid       (alu_valid),
      .i_alu_ready       (alu_ready),
      .o_alu             (alu),
      .i_alu_wr_valid    (alu_wr_valid),
      .i_alu_wr          (alu_wr),
      .o_fetch_valid     (fetch_valid),
      .i_fetch_ready     (fetch_ready),
      .o_fetch           (fetch),
      .i_fill_valid      (fill_valid),
      .o_fill_ready      (fill_ready),
      .i_fill            (fill),
      .o_write_valid     (write_valid),
      .i_write_ready     (write_ready),
      .o_write           (write),
      .i_write_done_valid(write_done_valid),
      .i_write_done      (write_done),
      .i_evict_valid     (evict_valid),
      .o_evict_ready     (evict_ready),
      .i_evict_entry     (evict_entry),
      .o_evict_done_valid(evict_done_valid),
      .o_evict_done_entry(evict_done_entry),
      .i_flush_valid     (flush_valid),
      .o_flush_ready     (flush_ready),
      .o_flush_done      (flush_done),
      .i_acq_clean       (acq_clean),
      .i_age_limit       (age_limit),
      .i_leave_wb        (leave_wb),
      .i_region_change   (region_change),
      .o_flush_busy      (flush_busy),
      .o_evt_local       (evt_local),
      .o_evt_fetch_error (evt_fetch_error)
  );

  // RANDOM NUMBERS
  // Own generator, so both simulators draw the same sequence from one seed.
  int unsigned rng_state;
  int unsigned seed;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction

  function automatic int unsigned between(input int unsigned low, input int unsigned high);
    return low + rnd() % (high - low + 1);
  endfunction

  // SLICE AND REFERENCE STATE
  logic [CHUNK_BITS-1:0] mem[CHUNKS];  // the slice's copy
  logic [CHUNK_BITS-1:0] golden[CHUNKS];  // every atomic and plain write applied in order
  bit region_wb[CHUNKS];
  bit far_held[CHUNKS];

  function automatic int unsigned index_of(input chunk_t chunk);
    return int'(chunk - BASE_CHUNK);
  endfunction

  function automatic chunk_t chunk_at(input int unsigned index);
    return BASE_CHUNK + CHUNK_W'(index);
  endfunction

  function automatic logic [CHUNK_BITS-1:0] merge(input logic [CHUNK_BITS-1:0] base,
                                                  input logic [CHUNK_BITS-1:0] data,
                                                  input logic [MASK_W-1:0] mask);
    logic [CHUNK_BITS-1:0] result;
    result = base;
    for (int b = 0; b < MASK_W; b++) begin
      if (mask[b]) begin
        result[8*b+:8] = data[8*b+:8];
      end
    end
    return result;
  endfunction

  // 32-bit ADD on the selected lanes
  function automatic logic [CHUNK_BITS-1:0] apply_add(input logic [CHUNK_BITS-1:0] old,
                                                      input logic [CHUNK_BITS-1:0] operand,
                                                      input logic [MASK_W-1:0] mask);
    logic [CHUNK_BITS-1:0] result;
    result = old;
    for (int l = 0; l < LANES; l++) begin
      if (mask[4*l]) begin
        result[32*l+:32] = old[32*l+:32] + operand[32*l+:32];
      end
    end
    return result;
  endfunction

  function automatic logic [CHUNK_BITS-1:0] random_chunk();
    logic [CHUNK_BITS-1:0] value;
    for (int w = 0; w < CHUNK_BITS / 32; w++) begin
      value[32*w+:32] = rnd();
    end
    return value;
  endfunction

  function automatic logic [MASK_W-1:0] random_lanes();
    logic [MASK_W-1:0] mask;
    logic [ LANES-1:0] lanes;
    lanes = LANES'(rnd());
    if (lanes == '0) begin
      lanes[rnd()%LANES] = 1'b1;
    end
    for (int l = 0; l < LANES; l++) begin
      mask[4*l+:4] = {4{lanes[l]}};
    end
    return mask;
  endfunction

  // MODEL QUEUES
  typedef struct {
    logic [BUF_W-1:0]      entry;
    logic [MASK_W-1:0]     mask;
    logic [CHUNK_BITS-1:0] operand;
    logic [CHUNK_BITS-1:0] old;
    logic [TXN_TAG_W-1:0]  tag;
  } expect_t;

  typedef struct {
    int unsigned           due;
    logic [BUF_W-1:0]      entry;
    logic [CHUNK_BITS-1:0] data;
    logic                  error;
  } fill_item_t;

  typedef struct {
    int unsigned      due;
    logic [BUF_W-1:0] entry;
  } done_item_t;

  typedef struct {
    int unsigned           stamp;
    logic [BUF_W-1:0]      entry;
    logic [MASK_W-1:0]     mask;
    logic [CHUNK_BITS-1:0] data;
  } result_log_t;

  expect_t expected[$];
  fill_item_t fills[$];
  done_item_t dones[$];
  result_log_t results[$];
  int presented_fill;

  // ALU MODEL
  typedef struct {
    int unsigned           due;
    logic [BUF_W-1:0]      entry;
    logic [MASK_W-1:0]     mask;
    logic [CHUNK_BITS-1:0] data;
  } pending_t;

  pending_t pending[$];  // results computed and not yet written, in order
  int unsigned alu_lat_max;  // 1 is a write in the cycle after the take
  bit alu_waiting;
  int unsigned alu_since;

  // SLICE MODEL SETTINGS
  int unsigned alu_ready_pct;
  int unsigned fetch_ready_pct;
  int unsigned write_ready_pct;
  int unsigned fill_lat_min;
  int unsigned fill_lat_max;
  int unsigned done_lat_min;
  int unsigned done_lat_max;
  int unsigned fill_error_pct;

  // RANDOM I2 SETTINGS
  bit random_on;
  bit pause_ops;
  int unsigned pool_first;
  int unsigned pool_size;
  int unsigned plain_pct;
  int unsigned evict_pct;
  int unsigned acq_pct;

  // DIRECTED COMMANDS FOR ONE CYCLE
  bit cmd_op;
  int unsigned cmd_op_chunk;
  bit cmd_alloc;
  int unsigned cmd_alloc_chunk;
  bit cmd_clean;
  logic [BUF_W-1:0] cmd_clean_entry;
  bit cmd_acq;
  bit cmd_leave;
  bit cmd_region;

  // LONGER HANDSHAKES
  bit evict_req;
  int unsigned evict_chunk;
  bit evict_wait;
  bit flush_req;
  bit flush_wait;
  bit flush_set[CHUNKS];

  // COUNTS
  int unsigned cycle;
  int unsigned errors;
  int unsigned op_count;
  int unsigned result_count;
  int unsigned fetch_count;
  int unsigned fail_count;
  int unsigned write_count;
  int unsigned writes_open;
  int unsigned evict_count;
  int unsigned flush_count;
  int unsigned plain_count;
  int unsigned busy_write_count;
  int unsigned tag_counter;

  task automatic fail_check(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic int find_entry(input int unsigned index);
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      if (tags[e].valid && tags[e].chunk == chunk_at(index)) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic bit entry_idle(input int e);
    return !tags[e].fetching && !tags[e].dirty && !tags[e].busy && !tags[e].writing;
  endfunction

  // INPUT DEFAULTS
  task automatic clear_inputs();
    op_valid      = 1'b0;
    op            = '0;
    alloc_valid   = 1'b0;
    alloc_chunk   = '0;
    alloc_wb      = 1'b0;
    clean_valid   = 1'b0;
    clean_entry   = '0;
    free_valid    = 1'b0;
    free_entry    = '0;
    acq_clean     = 1'b0;
    leave_wb      = 1'b0;
    region_change = 1'b0;
  endtask

  task automatic drive_op(input int unsigned index, input int e);
    op_valid        = 1'b1;
    op              = '0;
    op.entry        = BUF_W'(e);
    op.req.op       = REQ_REDUCE;
    op.req.cls      = CLASS_LOCAL;
    op.req.amo_op   = 4'(AMO_ADD);
    op.req.amo_type = 3'(TYPE_U32);
    op.req.sem      = SEM_RELAXED;
    op.req.chunk    = chunk_at(index);
    op.req.mask     = random_lanes();
    op.req.data     = random_chunk();
    op.req.tag      = TXN_TAG_W'(tag_counter);
    op.req.id       = REQ_ID_W'(rnd());
  endtask

  task automatic drive_alloc(input int unsigned index);
    alloc_valid = 1'b1;
    alloc_chunk = chunk_at(index);
    alloc_wb    = region_wb[index];
  endtask

  // A plain write that passes I2 is taken by the slice, so the slice copy and the
  // reference change together.
  task automatic plain_write(input int unsigned index);
    logic [CHUNK_BITS-1:0] data;
    logic [MASK_W-1:0] mask;
    data = random_chunk();
    mask = {rnd(), rnd()};
    mem[index] = merge(mem[index], data, mask);
    golden[index] = merge(golden[index], data, mask);
    plain_count++;
  endtask

  // RANDOM I2
  task automatic drive_random();
    int unsigned index;
    int e;
    int unsigned roll;
    index = pool_first + rnd() % pool_size;
    e = find_entry(index);
    roll = rnd() % 100;
    if (far_held[index]) begin
      return;
    end
    if (roll < plain_pct) begin
      if (e < 0) begin
        plain_write(index);
      end else if (entry_idle(e)) begin
        free_valid = 1'b1;
        free_entry = BUF_W'(e);
        plain_write(index);
      end else if (tags[e].dirty) begin
        clean_valid = 1'b1;
        clean_entry = BUF_W'(e);
      end
    end else if (roll < plain_pct + evict_pct) begin
      if (e >= 0 && !tags[e].fetching && !tags[e].busy && !evict_req && !evict_wait) begin
        evict_req = 1'b1;
        evict_chunk = index;
        evict_entry = BUF_W'(e);
        far_held[index] = 1'b1;
      end
    end else if (!pause_ops) begin
      if (e >= 0 && !tags[e].fetching) begin
        drive_op(index, e);
      end else if (e < 0 && alloc_ok) begin
        drive_alloc(index);
      end
    end
    if (chance(acq_pct)) begin
      acq_clean = 1'b1;
    end
  endtask

  // DRIVE ONE CYCLE
  task automatic drive();
    int pick;
    clear_inputs();

    // ALU write of the result taken in the cycle before
    alu_wr_valid = 1'b0;
    alu_wr = '0;
    if (pending.size() != 0 && pending[0].due <= cycle) begin
      pending_t item;
      item = pending.pop_front();
      alu_wr_valid = 1'b1;
      alu_wr.entry = item.entry;
      alu_wr.mask = item.mask;
      alu_wr.data = item.data;
      results.push_back('{cycle, item.entry, item.mask, item.data});
      if (results.size() > LOG_DEPTH) begin
        void'(results.pop_front());
      end
    end
    alu_ready   = chance(alu_ready_pct);

    // slice answers
    fetch_ready = chance(fetch_ready_pct);
    write_ready = chance(write_ready_pct);
    if (presented_fill < 0) begin
      for (int i = 0; i < fills.size(); i++) begin
        if (fills[i].due <= cycle) begin
          presented_fill = i;
          break;
        end
      end
    end
    fill_valid = presented_fill >= 0;
    fill = '0;
    if (presented_fill >= 0) begin
      fill.entry = fills[presented_fill].entry;
      fill.data  = fills[presented_fill].data;
      fill.error = fills[presented_fill].error;
    end
    write_done_valid = 1'b0;
    write_done = '0;
    pick = -1;
    for (int i = 0; i < dones.size(); i++) begin
      if (dones[i].due <= cycle) begin
        pick = i;
        break;
      end
    end
    if (pick >= 0) begin
      write_done_valid = 1'b1;
      write_done.entry = dones[pick].entry;
      write_done.error = chance(5);
      dones.delete(pick);
      writes_open--;
    end

    // I2
    if (random_on && rst_n) begin
      drive_random();
    end
    // one decision a cycle, an allocation or an operation
    if (cmd_alloc && alloc_ok && find_entry(cmd_alloc_chunk) < 0) begin
      drive_alloc(cmd_alloc_chunk);
      cmd_alloc = 1'b0;
    end else if (cmd_op) begin
      int e;
      e = find_entry(cmd_op_chunk);
      if (e >= 0 && !tags[e].fetching) begin
        drive_op(cmd_op_chunk, e);
      end
    end
    if (cmd_clean) begin
      clean_valid = 1'b1;
      clean_entry = cmd_clean_entry;
      cmd_clean   = 1'b0;
    end
    acq_clean = acq_clean || cmd_acq;
    leave_wb = cmd_leave;
    region_change = cmd_region;
    cmd_acq = 1'b0;
    cmd_leave = 1'b0;
    cmd_region = 1'b0;
    evict_valid = evict_req;
    flush_valid = flush_req;
  endtask

  // WAKE-UPS
  // A fall of fetching, dirty, busy or writing, or a free, must come with a wake pulse
  // in the first cycle that shows it, or a request held in I2 would wait for ever.
  buf_tag_t [BUF_ENTRIES-1:0] last_tags;
  bit last_known;

  logic [BUF_ENTRIES-1:0] fail_expected;

  task automatic check_wake();
    if (last_known && fail !== fail_expected) begin
      fail_check($sformatf("fail pulses %h, failed fills %h", fail, fail_expected));
    end
    fail_expected = '0;
    if (last_known) begin
      for (int e = 0; e < BUF_ENTRIES; e++) begin
        if (last_tags[e].valid && !wake[e] &&
            (!tags[e].valid || (last_tags[e].fetching && !tags[e].fetching) ||
             (last_tags[e].dirty && !tags[e].dirty) || (last_tags[e].busy && !tags[e].busy) ||
             (last_tags[e].writing && !tags[e].writing))) begin
          fail_check($sformatf("entry %0d changed without a wake pulse", e));
        end
      end
    end
    last_tags  = tags;
    last_known = rst_n;
  endtask

  // OBSERVE ONE CYCLE
  task automatic observe();
    check_wake();

    // reference takes operations in acceptance order
    if (op_valid && op_ready) begin
      int unsigned index;
      index = index_of(op.req.chunk);
      expected.push_back('{op.entry, op.req.mask, op.req.data, golden[index], op.req.tag});
      golden[index] = apply_add(golden[index], op.req.data, op.req.mask);
      op_count++;
      tag_counter++;
    end

    // ALU take of L2, with old and the results written since the RAM read
    if (alu_valid && !alu_waiting) begin
      alu_since = cycle;
    end
    if (alu_valid && alu_ready) begin
      logic [CHUNK_BITS-1:0] old;
      expect_t item;
      old = alu.old;
      foreach (results[i]) begin
        if (results[i].stamp + 1 >= alu_since && results[i].entry == alu.entry) begin
          old = merge(old, results[i].data, results[i].mask);
        end
      end
      foreach (pending[i]) begin
        if (pending[i].entry == alu.entry) begin
          old = merge(old, pending[i].data, pending[i].mask);
        end
      end
      if (expected.size() == 0) begin
        fail_check("ALU operation with none accepted");
      end else begin
        item = expected.pop_front();
        if (item.entry != alu.entry || item.mask != alu.mask || item.operand != alu.operand ||
            item.tag != alu.tag || !alu.reduce || alu.amo_op != AMO_ADD) begin
          fail_check(
              $sformatf(
              "ALU operation out of order or changed (entry %0d, want %0d)", alu.entry, item.entry
              ));
        end
        if (old !== item.old) begin
          fail_check($sformatf("entry %0d: old chunk differs from the reference", alu.entry));
        end
      end
      begin
        pending_t item;
        item.due = cycle + between(1, alu_lat_max);
        if (pending.size() != 0 && item.due <= pending[pending.size()-1].due) begin
          item.due = pending[pending.size()-1].due + 1;
        end
        item.entry = alu.entry;
        item.mask  = alu.mask;
        item.data  = apply_add(old, alu.operand, alu.mask);
        pending.push_back(item);
      end
      result_count++;
    end
    alu_waiting = alu_valid && !alu_ready;

    // The slice reads its copy when it takes a fetch.
    if (fetch_valid && fetch_ready) begin
      fill_item_t  item;
      int unsigned index;
      index = index_of(fetch.chunk);
      item.due = cycle + between(fill_lat_min, fill_lat_max);
      item.entry = fetch.entry;
      item.data = mem[index];
      item.error = chance(fill_error_pct);
      fills.push_back(item);
      fetch_count++;
    end
    if (fill_valid && fill_ready) begin
      if (fill.error) begin
        fail_count++;
        fail_expected[fill.entry] = 1'b1;
      end
      fills.delete(presented_fill);
      presented_fill = -1;
    end

    // The slice applies a write when it takes it.
    if (write_valid && write_ready) begin
      int unsigned index;
      done_item_t  item;
      index = index_of(write.chunk);
      mem[index] = merge(mem[index], write.data, write.mask);
      item.due = cycle + between(done_lat_min, done_lat_max);
      item.entry = write.entry;
      dones.push_back(item);
      writes_open++;
      write_count++;
      if (tags[write.entry].busy) begin
        busy_write_count++;
      end
    end

    // eviction for the far engine
    if (evict_valid && evict_ready) begin
      evict_req  = 1'b0;
      evict_wait = 1'b1;
    end
    if (evict_done_valid) begin
      if (!evict_wait || evict_done_entry != evict_entry) begin
        fail_check("eviction answered that was not asked for");
      end
      evict_wait = 1'b0;
      evict_count++;
      far_held[evict_chunk] = 1'b0;
      if (find_entry(evict_chunk) >= 0 && tags[find_entry(evict_chunk)].valid) begin
        fail_check($sformatf("chunk %0d still buffered after its eviction", evict_chunk));
      end
      if (mem[evict_chunk] !== golden[evict_chunk]) begin
        fail_check($sformatf("chunk %0d evicted without its dirty bytes", evict_chunk));
      end
    end

    // release flush
    if (flush_valid && flush_ready) begin
      flush_req  = 1'b0;
      flush_wait = 1'b1;
      for (int c = 0; c < CHUNKS; c++) begin
        int e;
        e = find_entry(c);
        flush_set[c] = e >= 0 && !u_dut.wb_r[e];
      end
    end
    if (flush_done) begin
      if (!flush_wait) begin
        fail_check("flush done without a flush");
      end
      flush_wait = 1'b0;
      flush_count++;
      for (int c = 0; c < CHUNKS; c++) begin
        if (flush_set[c] && mem[c] !== golden[c]) begin
          fail_check($sformatf("chunk %0d of a write-through region not written by the flush", c));
        end
      end
    end
  endtask

  // MODELS, ONCE A CYCLE
  // Inputs change at the falling edge and handshakes are read just after it, so the
  // models see what the rising edge will take. Directed steps run after both.
  always @(negedge clk) begin
    if (rst_n) begin
      drive();
      #1;
      observe();
    end else begin
      clear_inputs();
      alu_wr_valid = 1'b0;
      fill_valid = 1'b0;
      write_done_valid = 1'b0;
      evict_valid = 1'b0;
      flush_valid = 1'b0;
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic step();
    @(negedge clk);
    #2;
  endtask

  task automatic steps(input int unsigned count);
    repeat (count) step();
  endtask

  // Wait until no operation, fetch, write or eviction is in flight.
  task automatic settle();
    int unsigned limit;
    limit = 0;
    step();
    while (limit < 5000) begin
      bit busy;
      busy = expected.size() != 0 || pending.size() != 0 || fills.size() != 0 || writes_open != 0 ||
             fetch_valid || write_valid || evict_req || evict_wait || flush_req || flush_wait ||
             flush_busy;
      for (int e = 0; e < BUF_ENTRIES; e++) begin
        busy = busy || tags[e].busy || tags[e].writing || tags[e].fetching;
      end
      if (!busy) begin
        return;
      end
      step();
      limit++;
    end
    fail_check("buffer did not settle");
  endtask

  // Write every dirty entry and compare the slice with the reference.
  task automatic drain_and_compare(input string when);
    bit saved_random;
    saved_random = random_on;
    random_on = 1'b0;
    settle();
    cmd_leave = 1'b1;
    step();
    settle();
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      if (tags[e].dirty) begin
        fail_check($sformatf("%s: entry %0d still dirty after the flush", when, e));
      end
    end
    for (int c = 0; c < CHUNKS; c++) begin
      if (mem[c] !== golden[c]) begin
        fail_check($sformatf("%s: chunk %0d differs from the reference", when, c));
      end
    end
    random_on = saved_random;
  endtask

  task automatic reset_models();
    expected.delete();
    fills.delete();
    dones.delete();
    results.delete();
    presented_fill = -1;
    pending.delete();
    alu_waiting = 1'b0;
    writes_open = 0;
    evict_req = 1'b0;
    evict_wait = 1'b0;
    flush_req = 1'b0;
    flush_wait = 1'b0;
    cmd_op = 1'b0;
    cmd_alloc = 1'b0;
    cmd_clean = 1'b0;
    cmd_acq = 1'b0;
    cmd_leave = 1'b0;
    cmd_region = 1'b0;
    // Buffer contents are dropped by a reset, so the slice copy is the reference.
    for (int c = 0; c < CHUNKS; c++) begin
      golden[c]   = mem[c];
      far_held[c] = 1'b0;
    end
  endtask

  task automatic do_reset(input int unsigned length);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    last_known = 1'b0;
    fail_expected = '0;
    reset_models();
    repeat (length) step();
    rst_n = 1'b1;
  endtask

  task automatic defaults();
    alu_ready_pct   = 100;
    alu_lat_max     = 1;
    fetch_ready_pct = 100;
    write_ready_pct = 100;
    fill_lat_min    = 2;
    fill_lat_max    = 8;
    done_lat_min    = 2;
    done_lat_max    = 8;
    fill_error_pct  = 0;
    random_on       = 1'b0;
    pause_ops       = 1'b0;
    pool_first      = 0;
    pool_size       = CHUNKS;
    plain_pct       = 0;
    evict_pct       = 0;
    acq_pct         = 0;
    age_limit       = '0;
  endtask

  // Bring chunk index into the buffer and wait for its fill.
  task automatic load(input int unsigned index);
    cmd_alloc = find_entry(index) < 0;
    cmd_alloc_chunk = index;
    while (cmd_alloc) begin
      step();
    end
    while (find_entry(
        index
    ) < 0 || tags[find_entry(
        index
    )].fetching) begin
      step();
    end
  endtask

  task automatic one_op(input int unsigned index);
    cmd_op = 1'b1;
    cmd_op_chunk = index;
    do begin
      step();
    end while (!(op_valid && op_ready));
    cmd_op = 1'b0;
  endtask

  // DIRECTED: VICTIM CHOICE AND ROOM WRITES
  task automatic test_victims();
    int order[$];
    int e;
    int oldest_clean;
    $display("test victims");
    defaults();
    for (int c = 0; c < BUF_ENTRIES; c++) begin
      load(c);
      order.push_back(find_entry(c));
    end
    settle();

    // Dirty the four oldest entries, so the fifth is the victim.
    for (int c = 0; c < 4; c++) begin
      one_op(c);
    end
    settle();
    oldest_clean = order[4];
    steps(2);
    if (!alloc_ok || alloc_entry != BUF_W'(oldest_clean)) begin
      fail_check(
          $sformatf(
          "victim %0d (ok %0b), oldest clean entry is %0d", alloc_entry, alloc_ok, oldest_clean));
    end

    // With every entry dirty, the oldest dirty one is written to make room.
    for (int c = 4; c < BUF_ENTRIES; c++) begin
      one_op(c);
    end
    write_ready_pct = 0;
    settle_ops();
    steps(4);
    if (alloc_ok) begin
      fail_check("allocation offered with every entry dirty");
    end
    if (!write_valid || write.entry != BUF_W'(order[0])) begin
      fail_check($sformatf(
                 "room write of entry %0d (valid %0b), oldest dirty is %0d",
                 write.entry,
                 write_valid,
                 order[0]
                 ));
    end
    write_ready_pct = 100;
    settle();
    steps(2);
    e = find_entry(0);
    if (!alloc_ok || alloc_entry != BUF_W'(e)) begin
      fail_check($sformatf("victim after the room write is %0d, want %0d", alloc_entry, e));
    end
    load(BUF_ENTRIES);
    if (find_entry(0) >= 0) begin
      fail_check("the written entry was not the one taken");
    end
    drain_and_compare("victims");
  endtask

  // Wait for operations only, with writes left as they are.
  task automatic settle_ops();
    int unsigned limit;
    limit = 0;
    while (limit < 2000) begin
      bit busy;
      busy = expected.size() != 0 || pending.size() != 0;
      for (int e = 0; e < BUF_ENTRIES; e++) begin
        busy = busy || tags[e].busy;
      end
      if (!busy) begin
        return;
      end
      step();
      limit++;
    end
    fail_check("operations did not finish");
  endtask

  // DIRECTED: HOT CHUNK WITH WRITES UNDER WAY
  // One chunk takes an operation in every cycle while the age limit and plain reads
  // make the buffer write it. The writes must not stop the operations.
  task automatic test_hot();
    int unsigned taken;
    int unsigned offered;
    int unsigned writes_before;
    int unsigned busy_before;
    int e;
    $display("test hot");
    defaults();
    age_limit = 16'd64;
    done_lat_min = 6;
    done_lat_max = 8;
    load(40);
    e = find_entry(40);
    taken = 0;
    offered = 0;
    writes_before = write_count;
    busy_before = busy_write_count;
    cmd_op = 1'b1;
    cmd_op_chunk = 40;
    for (int i = 0; i < HOT_CYCLES; i++) begin
      if (i % 97 == 50) begin
        cmd_clean = 1'b1;
        cmd_clean_entry = BUF_W'(e);
      end
      if (i == HOT_CYCLES / 2) begin
        cmd_alloc = 1'b1;
        cmd_alloc_chunk = 41;
      end
      if (i == HOT_CYCLES / 2 + 40 && (find_entry(41) < 0 || tags[find_entry(41)].fetching)) begin
        fail_check("fill of a second chunk not taken within 40 cycles of hot operations");
      end
      step();
      offered++;
      if (op_valid && op_ready) begin
        taken++;
      end
    end
    cmd_op = 1'b0;
    $display(
        "hot chunk: %0d of %0d cycles took an operation (%0d per mille, target %0d), %0d writes, %0d while busy",
        taken, offered, taken * 1000 / offered, HOT_TARGET_PERMILLE, write_count - writes_before,
        busy_write_count - busy_before);
    if (taken * 1000 < offered * HOT_TARGET_PERMILLE) begin
      fail_check("hot chunk below 0.95 operations per cycle");
    end
    if (write_count - writes_before < HOT_CYCLES / 128) begin
      fail_check("hot chunk was not written while it took operations");
    end
    if (busy_write_count == busy_before) begin
      fail_check("no write was issued while operations were in flight");
    end
    drain_and_compare("hot");
  endtask

  // DIRECTED: EVICTION BEFORE A FAR ATOMIC
  task automatic test_evict();
    int e;
    int unsigned written_at;
    int unsigned done_at;
    $display("test evict");
    defaults();
    done_lat_min = 20;
    done_lat_max = 20;
    load(7);
    one_op(7);
    one_op(7);
    settle_ops();
    e = find_entry(7);
    far_held[7] = 1'b1;
    evict_req = 1'b1;
    evict_chunk = 7;
    evict_entry = BUF_W'(e);
    written_at = 0;
    done_at = 0;
    while (evict_req || evict_wait) begin
      step();
      if (write_valid && write_ready && write.entry == BUF_W'(e)) begin
        written_at = cycle;
      end
      if (evict_done_valid) begin
        done_at = cycle;
      end
    end
    if (written_at == 0 || done_at < written_at + 20) begin
      fail_check($sformatf(
                 "eviction done in cycle %0d before its write (cycle %0d) was answered",
                 done_at,
                 written_at
                 ));
    end

    // An entry already freed is answered at once.
    far_held[7] = 1'b1;
    evict_req   = 1'b1;
    evict_entry = BUF_W'(e);
    steps(4);
    if (evict_req || evict_wait) begin
      fail_check("eviction of a free entry not answered");
    end
    drain_and_compare("evict");
  endtask

  // DIRECTED: RELEASE FLUSH, ACQUIRE CLEAN, LEAVING WRITE-BACK
  task automatic test_flush();
    int e_wb;
    int e_wt;
    int e_clean;
    $display("test flush");
    defaults();
    region_wb[10] = 1'b1;
    region_wb[11] = 1'b0;
    region_wb[12] = 1'b0;
    region_wb[13] = 1'b1;
    load(10);
    load(11);
    load(12);
    load(13);
    one_op(10);
    one_op(11);
    settle();
    e_wb = find_entry(10);
    e_wt = find_entry(11);
    e_clean = find_entry(12);
    flush_req = 1'b1;
    while (flush_req || flush_wait) begin
      step();
    end
    if (!tags[e_wb].dirty) begin
      fail_check("flush wrote an entry of a write-back region");
    end
    if (tags[e_wt].dirty) begin
      fail_check("flush left an entry of a write-through region dirty");
    end

    // Acquire clean frees clean entries of write-through regions only.
    cmd_acq = 1'b1;
    steps(2);
    if (find_entry(12) >= 0 || find_entry(11) >= 0) begin
      fail_check("acquire clean left a clean write-through entry");
    end
    if (find_entry(13) < 0 || find_entry(10) < 0) begin
      fail_check("acquire clean freed an entry of a write-back region");
    end
    if (tags[e_clean].valid && tags[e_clean].chunk == chunk_at(12)) begin
      fail_check("clean entry still holds its chunk");
    end

    // A region change clears the write-back flags, so the next flush writes chunk 10.
    cmd_region = 1'b1;
    step();
    flush_req = 1'b1;
    while (flush_req || flush_wait) begin
      step();
    end
    if (tags[find_entry(10)].dirty) begin
      fail_check("flush after a region change left the entry dirty");
    end

    // Leaving write-back keeps flush busy until every dirty entry is written and answered.
    region_wb[14] = 1'b1;
    load(14);
    one_op(14);
    settle_ops();
    done_lat_min = 30;
    done_lat_max = 30;
    cmd_leave = 1'b1;
    step();
    if (!flush_busy) begin
      fail_check("flush busy low in the cycle of the leave pulse");
    end
    steps(10);
    if (!flush_busy) begin
      fail_check("flush busy fell before the write was answered");
    end
    settle();
    if (flush_busy || mem[14] !== golden[14]) begin
      fail_check("leaving write-back did not write the dirty entry");
    end
    region_wb[10] = 1'b0;
    region_wb[13] = 1'b0;
    region_wb[14] = 1'b0;
    drain_and_compare("flush");
  endtask

  // DIRECTED: FAILED FETCH
  task automatic test_fetch_error();
    int unsigned fails_before;
    $display("test fetch error");
    defaults();
    fill_error_pct = 100;
    fails_before = fail_count;
    cmd_alloc = 1'b1;
    cmd_alloc_chunk = 20;
    while (cmd_alloc) begin
      step();
    end
    settle();
    if (fail_count != fails_before + 1 || find_entry(20) >= 0) begin
      fail_check(
          $sformatf(
          "failed fetch: %0d fail pulses, entry %0d", fail_count - fails_before, find_entry(20)));
    end
    fill_error_pct = 0;
    load(20);
    one_op(20);
    drain_and_compare("fetch error");
  endtask

  // DIRECTED: THREE WRITES IN FLIGHT
  task automatic test_write_limit();
    int e;
    $display("test write limit");
    defaults();
    age_limit = 16'd1;
    done_lat_min = 60;
    done_lat_max = 60;
    load(30);
    e = find_entry(30);
    for (int i = 0; i < 8; i++) begin
      one_op(30);
      steps(4);
    end
    if (u_dut.writes_r[e] != 2'd3) begin
      fail_check($sformatf(
                 "entry with slow answers has %0d writes in flight, want 3", u_dut.writes_r[e]));
    end
    drain_and_compare("write limit");
  endtask

  // DIRECTED: AGE LIMIT
  // An entry left dirty is written once it has been dirty for the limit, not before,
  // and within the few cycles of the compare, the choice and the copy after it.
  task automatic test_age();
    int e;
    int unsigned dirty_at;
    int unsigned write_at;
    $display("test age");
    defaults();
    for (int limit = 5; limit <= 45; limit += 20) begin
      age_limit = AGE_W'(limit);
      load(33);
      e = find_entry(33);
      one_op(33);
      while (!tags[e].dirty) begin
        step();
      end
      dirty_at = cycle;
      while (!write_valid) begin
        step();
      end
      write_at = cycle;
      $display("age limit %0d: written %0d cycles after the entry became dirty", limit,
               write_at - dirty_at);
      if (write_at - dirty_at < limit || write_at - dirty_at > limit + 6) begin
        fail_check($sformatf(
                   "age limit %0d: write offered %0d cycles after the entry became dirty",
                   limit,
                   write_at - dirty_at
                   ));
      end
      settle();
    end

    // A limit of zero writes nothing.
    age_limit = '0;
    one_op(33);
    steps(200);
    if (!tags[find_entry(33)].dirty || write_valid) begin
      fail_check("entry written with the age limit off");
    end
    drain_and_compare("age");
  endtask

  // RANDOM TRAFFIC
  task automatic test_random(input int unsigned cycles, input bit with_reset);
    $display("test random%s", with_reset ? " with reset" : "");
    defaults();
    alu_ready_pct   = 85;
    alu_lat_max     = 3;
    fetch_ready_pct = 70;
    write_ready_pct = 70;
    fill_lat_max    = 14;
    done_lat_max    = 14;
    fill_error_pct  = 3;
    plain_pct       = 6;
    evict_pct       = 2;
    acq_pct         = 1;
    age_limit       = AGE_W'(between(0, 64));
    for (int c = 0; c < CHUNKS; c++) begin
      region_wb[c] = chance(50);
    end
    random_on = 1'b1;
    for (int i = 0; i < cycles; i++) begin
      if (i % 2000 == 1000 && !flush_req && !flush_wait) begin
        flush_req = 1'b1;
      end
      pause_ops = flush_req || flush_wait;
      if (i % 5000 == 4000) begin
        cmd_region = 1'b1;
      end
      if (with_reset && i == cycles / 2) begin
        do_reset(3);
        if (!alloc_ok) begin
          step();
          if (!alloc_ok) begin
            fail_check("no allocation offered in the first cycle after reset");
          end
        end
      end
      step();
    end
    pause_ops = 1'b0;
    drain_and_compare("random");
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = seed * 32'h9E37_79B9 + 32'h1234_5678;
    $display("seed %0d", seed);
    cycle = 0;
    errors = 0;
    tag_counter = 0;
    defaults();
    for (int c = 0; c < CHUNKS; c++) begin
      mem[c] = random_chunk();
      region_wb[c] = 1'b0;
    end
    rst_n = 1'b0;
    clear_inputs();
    do_reset(4);

    test_victims();
    do_reset(2);
    test_hot();
    do_reset(2);
    test_evict();
    test_flush();
    test_fetch_error();
    test_write_limit();
    test_age();
    do_reset(2);
    test_random(RANDOM_CYCLES, 1'b0);
    test_random(RANDOM_CYCLES, 1'b1);

    $display(
        "operations %0d, results %0d, fetches %0d, failed %0d, writes %0d, evictions %0d, flushes %0d, plain writes %0d",
        op_count, result_count, fetch_count, fail_count, write_count, evict_count, flush_count,
        plain_count);
    if (errors != 0) begin
      $fatal(1, "FAIL amo_buf: %0d errors", errors);
    end
    $display("PASS amo_buf seed %0d", seed);
    $finish;
  end

endmodule
