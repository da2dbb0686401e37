// Conflict check and hold queue testbench: routing, wake-ups, per-line order and limits.
module tb;
  import bzm_amo_pkg::*;

  localparam int unsigned FAIL_LINES = 0;
  typedef enum logic [2:0] {
    OUT_PASS,
    OUT_LOCAL,
    OUT_FAR,
    OUT_RSP
  } out_e;

  // one request that left I2
  typedef struct {
    out_e                 kind;
    logic [TXN_TAG_W-1:0] tag;
    logic [BUF_W-1:0]     entry;
    logic                 error;
  } left_t;

  `include "hold_dut.svh"

  int unsigned                   errors;
  int unsigned                   cycle;
  left_t                         left           [$];
  int unsigned                   allocs;
  int unsigned                   cleans;
  int unsigned                   frees;
  int unsigned                   allocs_before_full;
  logic        [      BUF_W-1:0] last_clean;
  logic        [      BUF_W-1:0] last_free;
  logic                          last_far_hit;
  logic        [      BUF_W-1:0] last_far_entry;

  // OUTPUT MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (pass_valid && pass_ready) begin
        left.push_back('{OUT_PASS, pass.tag, '0, 1'b0});
      end
      if (local_valid && local_ready) begin
        left.push_back('{OUT_LOCAL, local_op.req.tag, local_op.entry, 1'b0});
      end
      if (far_valid && far_ready) begin
        left.push_back('{OUT_FAR, far_req.req.tag, far_req.buf_entry, 1'b0});
        last_far_hit   = far_req.buf_hit;
        last_far_entry = far_req.buf_entry;
      end
      if (rsp_valid && rsp_ready) begin
        left.push_back('{OUT_RSP, rsp.tag, '0, rsp.error});
      end
      if (alloc_valid) begin
        allocs++;
      end
      if (clean_valid) begin
        cleans++;
        last_clean = clean_entry;
      end
      if (free_valid) begin
        frees++;
        last_free = free_entry;
      end
    end
  end

  `include "check.svh"

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function automatic chunk_t chunk_at(input int unsigned line, input logic half);
    return {LINE_W'(line), half};
  endfunction

  function automatic amo_req_t make(input req_op_e op, input class_e cls, input chunk_t chunk,
                                    input logic [REQ_ID_W-1:0] id, input logic [TXN_TAG_W-1:0] tag);
    amo_req_t r;
    r        = '0;
    r.op     = op;
    r.cls    = cls;
    r.chunk  = chunk;
    r.mask   = '1;
    r.id     = id;
    r.tag    = tag;
    r.policy = bzm_pkg::POLICY_WB;
    return r;
  endfunction

  // offer a request as the stage head until I2 takes it
  task automatic offer(input amo_req_t r);
    int unsigned waited = 0;
    dec_valid = 1'b1;
    dec       = r;
    #1;
    while (!dec_ready && waited < 50) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check(dec_ready, $sformatf("tag %0d never taken by I2", r.tag));
    @(posedge clk);
    #1;
    dec_valid = 1'b0;
  endtask

  // next request to leave I2, within 30 cycles
  task automatic next_left(input string what, output left_t l, output logic seen);
    int unsigned waited = 0;
    while (left.size() == 0 && waited < 30) begin
      @(posedge clk);
      #1;
      waited++;
    end
    seen = left.size() != 0;
    if (seen) begin
      l = left.pop_front();
    end else begin
      check(1'b0, {what, ": nothing left I2"});
    end
  endtask

  task automatic expect_left(input out_e kind, input logic [TXN_TAG_W-1:0] tag, input string what);
    left_t l;
    logic  seen;
    next_left(what, l, seen);
    if (seen) begin
      check(l.kind == kind && l.tag == tag, $sformatf(
            "%s: left as %s tag %0d, expected %s tag %0d",
            what,
            l.kind.name(),
            l.tag,
            kind.name(),
            tag
            ));
    end
  endtask

  task automatic expect_error(input logic [TXN_TAG_W-1:0] tag, input string what);
    left_t l;
    logic  seen;
    next_left(what, l, seen);
    if (seen) begin
      check(l.kind == OUT_RSP && l.tag == tag && l.error, $sformatf(
            "%s: left as %s tag %0d error %0d, expected an error answer of tag %0d",
            what,
            l.kind.name(),
            l.tag,
            l.error,
            tag
            ));
    end
  endtask

  task automatic expect_quiet(input string what);
    wait_cycles(3);
    check(left.size() == 0, $sformatf("%s: %0d requests left I2", what, left.size()));
    left.delete();
  endtask

  // offer an atomic of a missing chunk, which allocates `entry` and leaves its fetch in flight
  task automatic offer_miss(input int unsigned entry, input amo_req_t r);
    alloc_ok    = 1'b1;
    alloc_entry = BUF_W'(entry);
    offer(r);
    alloc_ok = 1'b0;
    buf_tags[entry].valid    = 1'b1;
    buf_tags[entry].chunk    = r.chunk;
    buf_tags[entry].fetching = 1'b1;
  endtask

  // the fetch of `entry` fails
  task automatic fail_fetch(input int unsigned entry);
    buf_tags[entry] = '0;
    buf_fail[entry] = 1'b1;
    buf_wake[entry] = 1'b1;
    wait_cycles(1);
    buf_fail[entry] = 1'b0;
    buf_wake[entry] = 1'b0;
  endtask

  task automatic pulse_wake(input int unsigned entry);
    buf_wake[entry] = 1'b1;
    wait_cycles(1);
    buf_wake[entry] = 1'b0;
  endtask

  initial begin
    errors       = 0;
    cycle        = 0;
    allocs       = 0;
    cleans       = 0;
    frees        = 0;
    rst_n        = 1'b0;
    dec_valid    = 1'b0;
    dec          = '0;
    buf_tags     = '0;
    buf_wake     = '0;
    buf_fail     = '0;
    alloc_ok     = 1'b0;
    alloc_entry  = '0;
    far_tags     = '0;
    far_wake     = '0;
    bucket_block = '0;
    pass_ready   = 1'b1;
    local_ready  = 1'b1;
    far_ready    = 1'b1;
    rsp_ready    = 1'b1;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(1);

    // PLAIN REQUEST WITH NO CONFLICT LEAVES AT ONCE
    offer(make(REQ_READ, CLASS_PASS, chunk_at(10, 0), 6'd1, 8'd1));
    check(left.size() == 1, "plain read did not leave in its first I2 cycle");
    expect_left(OUT_PASS, 8'd1, "plain read");

    // LOCAL ATOMIC ON A VALID ENTRY
    buf_tags[3].valid = 1'b1;
    buf_tags[3].chunk = chunk_at(20, 1);
    offer(make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(20, 1), 6'd2, 8'd2));
    expect_left(OUT_LOCAL, 8'd2, "atomic on a valid entry");

    // MISS: ALLOCATE, HOLD, WAKE ON THE FETCH, THEN THE PLAIN READ BEHIND IT
    offer_miss(5, make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(30, 0), 6'd3, 8'd3));
    check(allocs == 1, "no allocation for a missing chunk");
    wait_cycles(1);
    check(held_ids[3] && evt_hold, "missing atomic not held");
    offer(make(REQ_READ, CLASS_PASS, chunk_at(30, 1), 6'd4, 8'd4));
    expect_quiet("read and atomic before the fetch");
    buf_tags[5].fetching = 1'b0;
    pulse_wake(5);
    expect_left(OUT_LOCAL, 8'd3, "atomic after its fetch");
    expect_left(OUT_PASS, 8'd4, "read behind the atomic of its line");
    check(!evt_hold, "queue not empty after both left");

    // PLAIN WRITE MEETS DIRTY BYTES: CLEAN, WAIT FOR THE WRITE, THEN FREE THE ENTRY
    buf_tags[5].dirty = 1'b1;
    offer(make(REQ_WRITE, CLASS_PASS, chunk_at(30, 0), 6'd5, 8'd5));
    check(cleans == 1 && last_clean == 5'd5, "no clean request for dirty bytes");
    buf_tags[5].dirty   = 1'b0;
    buf_tags[5].writing = 1'b1;
    expect_quiet("write while the unit's write is unanswered");
    buf_tags[5].writing = 1'b0;
    pulse_wake(5);
    expect_left(OUT_PASS, 8'd5, "write after the unit's write");
    check(frees == 1 && last_free == 5'd5, "plain write did not free the clean entry");
    buf_tags[5] = '0;

    // ATOMICS GO ON WHILE A UNIT WRITE IS IN FLIGHT, A PLAIN READ WAITS FOR ITS ANSWER
    buf_tags[6].valid = 1'b1;
    buf_tags[6].chunk = chunk_at(35, 0);
    buf_tags[6].writing = 1'b1;
    offer(make(REQ_REDUCE, CLASS_LOCAL, chunk_at(35, 0), 6'd15, 8'd15));
    expect_left(OUT_LOCAL, 8'd15, "reduction on an entry with a write in flight");
    offer(make(REQ_READ, CLASS_PASS, chunk_at(35, 1), 6'd16, 8'd16));
    expect_quiet("read of a line with a unit write in flight");
    buf_tags[6].writing = 1'b0;
    pulse_wake(6);
    expect_left(OUT_PASS, 8'd16, "read after the unit write was answered");
    buf_tags[6] = '0;

    // FAR ATOMIC ON A CHUNK DIRTY IN THE BUFFER GOES TO THE FAR ENGINE WITH ITS ENTRY
    buf_tags[8].valid = 1'b1;
    buf_tags[8].chunk = chunk_at(36, 1);
    buf_tags[8].dirty = 1'b1;
    buf_tags[8].busy = 1'b1;
    offer(make(REQ_ATOMIC, CLASS_FAR, chunk_at(36, 1), 6'd17, 8'd17));
    expect_quiet("far atomic while local operations of its chunk are in flight");
    buf_tags[8].busy = 1'b0;
    pulse_wake(8);
    expect_left(OUT_FAR, 8'd17, "far atomic after the local operations");
    check(last_far_hit && last_far_entry == 5'd8, "far atomic without its buffer entry");
    buf_tags[8] = '0;

    // FAR SLOT: FAR ATOMIC GOES, LOCAL ATOMIC AND READ OF THE LINE WAIT FOR THE SLOT
    far_tags[2].valid = 1'b1;
    far_tags[2].chunk = chunk_at(40, 0);
    offer(make(REQ_ATOMIC, CLASS_FAR, chunk_at(40, 0), 6'd6, 8'd6));
    expect_left(OUT_FAR, 8'd6, "far atomic of a held chunk");
    offer(make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(40, 1), 6'd7, 8'd7));
    offer(make(REQ_READ, CLASS_PASS, chunk_at(40, 0), 6'd8, 8'd8));
    expect_quiet("local atomic and read of a far-held line");
    buf_tags[9].valid = 1'b1;
    buf_tags[9].chunk = chunk_at(40, 1);
    far_tags[2] = '0;
    far_wake[2] = 1'b1;
    wait_cycles(1);
    far_wake[2] = 1'b0;
    expect_left(OUT_LOCAL, 8'd7, "local atomic after the far slot");
    expect_left(OUT_PASS, 8'd8, "read after the far slot");
    buf_tags[9] = '0;

    // FAILED FETCH ANSWERS THE WAITING ATOMIC WITH ERROR
    offer_miss(7, make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(50, 0), 6'd9, 8'd9));
    wait_cycles(2);
    fail_fetch(7);
    expect_left(OUT_RSP, 8'd9, "atomic whose fetch failed");

    // FAILED FETCH ANSWERS EVERY ATOMIC OF THE CHUNK QUEUED BEHIND THE FIRST
    // Later fetches would succeed, so a second allocation of the chunk shows a refetch.
    // The atomic of the line's other chunk is not failed.
    begin
      int unsigned count_before;
      count_before = allocs;
      offer_miss(12, make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(80, 0), 6'd20, 8'd70));
      offer(make(REQ_REDUCE, CLASS_LOCAL, chunk_at(80, 0), 6'd21, 8'd71));
      offer(make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(80, 0), 6'd22, 8'd72));
      offer(make(REQ_REDUCE, CLASS_LOCAL, chunk_at(80, 0), 6'd23, 8'd73));
      offer(make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(80, 1), 6'd24, 8'd74));
      expect_quiet("atomics of a chunk while its fetch is in flight");
      alloc_ok    = 1'b1;
      alloc_entry = 5'd13;
      fail_fetch(12);
      expect_error(8'd70, "first atomic of a failed fetch");
      expect_error(8'd71, "second atomic of a failed fetch");
      expect_error(8'd72, "third atomic of a failed fetch");
      expect_error(8'd73, "fourth atomic of a failed fetch");
      wait_cycles(2);
      alloc_ok = 1'b0;
      check(allocs == count_before + 2, $sformatf(
            "%0d allocations for one failed fetch and the other chunk, expected 2",
            allocs - count_before));
      check(held_ids[24] && !held_ids[21] && !held_ids[22] && !held_ids[23],
            "queue after the failed fetch holds more than the other chunk's atomic");
      buf_tags[13].valid = 1'b1;
      buf_tags[13].chunk = chunk_at(80, 1);
      pulse_wake(13);
      expect_left(OUT_LOCAL, 8'd74, "atomic of the other chunk after its own fetch");
      buf_tags[13] = '0;
    end

    // AN ATOMIC FAILED BEHIND A FAILED FETCH DOES NOT FAIL THE NEXT ONE
    // A plain read of the other chunk, held by a unit write, keeps the second atomic
    // queued, and a third one arrives after the first was answered. The third was
    // never waiting on the failed fetch, so it must fetch the chunk again.
    begin
      int unsigned count_before;
      buf_tags[15].valid   = 1'b1;
      buf_tags[15].chunk   = chunk_at(90, 1);
      buf_tags[15].writing = 1'b1;
      alloc_ok             = 1'b1;
      alloc_entry          = 5'd14;
      offer(make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(90, 0), 6'd30, 8'd100));
      alloc_ok              = 1'b0;
      buf_tags[14].valid    = 1'b1;
      buf_tags[14].chunk    = chunk_at(90, 0);
      buf_tags[14].fetching = 1'b1;
      offer(make(REQ_READ, CLASS_PASS, chunk_at(90, 1), 6'd31, 8'd101));
      offer(make(REQ_REDUCE, CLASS_LOCAL, chunk_at(90, 0), 6'd32, 8'd102));
      expect_quiet("atomics and read of a line before the fetch");
      buf_tags[14] = '0;
      buf_fail[14] = 1'b1;
      buf_wake[14] = 1'b1;
      wait_cycles(1);
      buf_fail[14] = 1'b0;
      buf_wake[14] = 1'b0;
      expect_error(8'd100, "atomic whose fetch failed");
      expect_quiet("read and atomic while the unit write is in flight");
      count_before = allocs;
      alloc_ok     = 1'b1;
      alloc_entry  = 5'd16;
      offer(make(REQ_REDUCE, CLASS_LOCAL, chunk_at(90, 0), 6'd33, 8'd103));
      buf_tags[15].writing = 1'b0;
      pulse_wake(15);
      expect_left(OUT_PASS, 8'd101, "read after the unit write");
      expect_error(8'd102, "atomic queued behind the failed fetch");
      for (int c = 0; c < 10 && allocs == count_before && left.size() == 0; c++) begin
        wait_cycles(1);
      end
      alloc_ok = 1'b0;
      check(left.size() == 0, "atomic accepted after the failed fetch left without a fetch");
      left.delete();
      check(allocs == count_before + 1, $sformatf(
            "%0d allocations for the atomic accepted after the failed fetch, expected 1",
            allocs - count_before));
      buf_tags[16].valid = 1'b1;
      buf_tags[16].chunk = chunk_at(90, 0);
      pulse_wake(16);
      expect_left(OUT_LOCAL, 8'd103, "atomic accepted after the failed fetch, after its own fetch");
      check(!evt_hold, "queue not empty after the line drained");
      buf_tags[15] = '0;
      buf_tags[16] = '0;
    end

    // BUCKET BLOCK HOLDS A PLAIN REQUEST
    bucket_block[bucket_of(LINE_W'(60))] = 1'b1;
    offer(make(REQ_READ, CLASS_PASS, chunk_at(60, 0), 6'd10, 8'd10));
    expect_quiet("read of a blocked bucket");
    bucket_block = '0;
    expect_left(OUT_PASS, 8'd10, "read after its bucket cleared");

    // PER-LINE ORDER: A READ WITH NO CONFLICT OF ITS OWN WAITS BEHIND AN ATOMIC OF ITS LINE
    offer(make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(70, 0), 6'd13, 8'd13));
    offer(make(REQ_READ, CLASS_PASS, chunk_at(70, 1), 6'd14, 8'd14));
    expect_quiet("read behind an atomic waiting for an entry");
    alloc_ok    = 1'b1;
    alloc_entry = 5'd11;
    begin
      int unsigned count_before;
      count_before = allocs;
      for (int c = 0; c < 5 && allocs == count_before; c++) begin
        wait_cycles(1);
      end
      check(allocs == count_before + 1, "no allocation once an entry could be allocated");
    end
    alloc_ok = 1'b0;
    buf_tags[11].valid    = 1'b1;
    buf_tags[11].chunk    = chunk_at(70, 0);
    buf_tags[11].fetching = 1'b1;
    expect_quiet("read behind an atomic waiting for its fetch");
    buf_tags[11].fetching = 1'b0;
    pulse_wake(11);
    expect_left(OUT_LOCAL, 8'd13, "atomic first of its line");
    expect_left(OUT_PASS, 8'd14, "read second of its line");
    buf_tags[11] = '0;

    // QUEUE FULL: SIXTEEN WAIT FOR AN ENTRY, THE NEXT ONE STALLS, A FENCE STILL PASSES
    allocs_before_full = allocs;
    for (int i = 0; i < HOLD_ENTRIES; i++) begin
      offer(make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(100 + i, 0), 6'd11, 8'(32 + i)));
    end
    expect_quiet("atomics waiting for an entry");
    dec_valid = 1'b1;
    dec       = make(REQ_ATOMIC, CLASS_LOCAL, chunk_at(200, 0), 6'd12, 8'd60);
    wait_cycles(3);
    check(!dec_ready, "request taken into a full hold queue");
    dec = make(REQ_RELEASE, CLASS_PASS, '0, 6'd12, 8'd61);
    #1;
    check(dec_ready, "fence held while the queue is full");
    wait_cycles(1);
    dec_valid = 1'b0;
    expect_left(OUT_PASS, 8'd61, "fence past a full queue");
    alloc_ok = 1'b1;
    wait_cycles(40);
    check(allocs == allocs_before_full + HOLD_ENTRIES, $sformatf(
          "%0d allocations for the waiting atomics", allocs - allocs_before_full));
    alloc_ok = 1'b0;

    wait_cycles(5);
    if (errors == 0) begin
      $display("PASS bzm_amo_hold after %0d cycles", cycle);
    end else begin
      $display("FAIL bzm_amo_hold: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #200000;
    $display("FAIL bzm_amo_hold: cycle watchdog");
    $fatal(1);
  end

endmodule
