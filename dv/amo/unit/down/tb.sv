// Slice side testbench: tags, answer routing, passed-request counts, release limit and acquire parts.
module tb;
  import bzm_amo_pkg::*;

  localparam int unsigned FAIL_LINES = 0;
  localparam int unsigned OWN = 63;

  // one request taken by the slice port
  typedef struct {
    logic [2:0]           op;
    logic [1:0]           scope;
    logic [ADDR_W-1:0]    addr;
    logic [MASK_W-1:0]    mask;
    logic [REQ_ID_W-1:0]  id;
    logic [TXN_TAG_W-1:0] tag;
    int unsigned          cycle;
  } taken_t;

  // one upstream response
  typedef struct {
    logic [1:0]            op;
    logic [REQ_ID_W-1:0]   id;
    logic [TXN_TAG_W-1:0]  tag;
    logic [CHUNK_BITS-1:0] data;
    logic                  error;
    int unsigned           cycle;
  } answered_t;

  `include "down_dut.svh"

  int unsigned                  errors;
  int unsigned                  cycle;
  taken_t                       taken            [$];
  answered_t                    answered         [$];
  int unsigned                  fence_dones;
  logic                         last_fence_error;
  int unsigned                  write_dones;
  int unsigned                  drop_dones;
  int unsigned                  acq_cleans;
  int unsigned                  pass_pushed;

  // MONITORS
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (dn_req_valid && dn_req_ready) begin
        taken.push_back('{dn_req_op, dn_req_scope, dn_req_addr, dn_req_mask, dn_req_id, dn_req_tag,
                        cycle});
      end
      if (rsp_valid && rsp_ready) begin
        answered.push_back('{rsp_op, rsp_id, rsp_tag, rsp_data, rsp_error, cycle});
      end
      if (fence_done_valid) begin
        fence_dones++;
        last_fence_error = fence_done_error;
      end
      if (write_done_valid) begin
        write_dones++;
      end
      if (drop_done_valid) begin
        drop_dones++;
      end
      if (acq_clean) begin
        acq_cleans++;
      end
      if (pass_valid && pass_ready) begin
        pass_pushed++;
      end
    end
  end

  `include "check.svh"

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function automatic amo_req_t make(input req_op_e op, input int unsigned line,
                                    input logic [REQ_ID_W-1:0] id, input logic [TXN_TAG_W-1:0] tag);
    amo_req_t r;
    r       = '0;
    r.op    = op;
    r.cls   = CLASS_PASS;
    r.chunk = {LINE_W'(line), 1'b0};
    r.mask  = '1;
    r.id    = id;
    r.tag   = tag;
    return r;
  endfunction

  task automatic push_pass(input amo_req_t r);
    pass_valid = 1'b1;
    pass       = r;
    do @(posedge clk); while (!pass_ready);
    #1;
    pass_valid = 1'b0;
  endtask

  // wait for the next request taken by the slice port
  task automatic next_taken(output taken_t t, input string what);
    int unsigned waited = 0;
    while (taken.size() == 0 && waited < 30) begin
      wait_cycles(1);
      waited++;
    end
    check(taken.size() != 0, {what, ": nothing reached the slice port"});
    t = taken.size() != 0 ? taken.pop_front() : '{default: '0};
  endtask

  // the slice answers one request
  task automatic answer(input bzm_pkg::rsp_op_e op, input logic [REQ_ID_W-1:0] id,
                        input logic [TXN_TAG_W-1:0] tag, input logic [CHUNK_BITS-1:0] data,
                        input logic error);
    dn_rsp_valid = 1'b1;
    dn_rsp_op    = 2'(op);
    dn_rsp_id    = id;
    dn_rsp_tag   = tag;
    dn_rsp_data  = data;
    dn_rsp_error = error;
    do @(posedge clk); while (!dn_rsp_ready);
    #1;
    dn_rsp_valid = 1'b0;
  endtask

  task automatic next_answered(output answered_t a, input string what);
    int unsigned waited = 0;
    while (answered.size() == 0 && waited < 30) begin
      wait_cycles(1);
      waited++;
    end
    check(answered.size() != 0, {what, ": no upstream response"});
    a = answered.size() != 0 ? answered.pop_front() : '{default: '0};
  endtask

  initial begin
    taken_t    t;
    taken_t    t2;
    answered_t a;
    int unsigned pushed_at;
    int unsigned answered_at;
    errors         = 0;
    cycle          = 0;
    fence_dones    = 0;
    write_dones    = 0;
    drop_dones     = 0;
    acq_cleans     = 0;
    pass_pushed    = 0;
    rst_n          = 1'b0;
    pass_valid     = 1'b0;
    pass           = '0;
    fence_valid    = 1'b0;
    fence          = '0;
    err_valid      = 1'b0;
    err            = '0;
    hold_rsp_valid = 1'b0;
    hold_rsp       = '0;
    alu_rsp_valid  = 1'b0;
    alu_rsp        = '0;
    far_rsp_valid  = 1'b0;
    far_rsp        = '0;
    fetch_valid    = 1'b0;
    fetch          = '0;
    fill_ready     = 1'b1;
    write_valid    = 1'b0;
    write          = '0;
    drop_valid     = 1'b0;
    drop           = '0;
    dn_req_ready   = 1'b1;
    dn_rsp_valid   = 1'b0;
    dn_rsp_op      = '0;
    dn_rsp_id      = '0;
    dn_rsp_tag     = '0;
    dn_rsp_data    = '0;
    dn_rsp_error   = 1'b0;
    rsp_ready      = 1'b1;
    wait_cycles(3);
    check(!dn_req_valid && !rsp_valid && !dn_rsp_ready && !pass_ready, "port active in reset");
    rst_n = 1'b1;
    wait_cycles(2);

    // PASSED READ: TWO CYCLES IN, ONE CYCLE OUT, TAG RESTORED
    pass_valid = 1'b1;
    pass       = make(REQ_READ, 5, 6'd9, 8'hA5);
    @(posedge clk);
    pushed_at = cycle;
    #1;
    pass_valid = 1'b0;
    next_taken(t, "passed read");
    check(t.cycle == pushed_at + 1, $sformatf(
          "passed read reached the slice %0d cycles after I2", t.cycle - pushed_at));
    check(t.op == 3'(REQ_READ) && t.id == 6'd9 && t.addr == {LINE_W'(5), 1'b0, 6'd0},
          "passed read changed on its way");
    dn_rsp_valid = 1'b1;
    dn_rsp_op    = 2'(bzm_pkg::RSP_READ_DATA);
    dn_rsp_id    = 6'd9;
    dn_rsp_tag   = t.tag;
    dn_rsp_data  = {16{32'hCAFE_F00D}};
    dn_rsp_error = 1'b0;
    @(posedge clk);
    answered_at = cycle;
    #1;
    dn_rsp_valid = 1'b0;
    next_answered(a, "passed read");
    check(a.cycle == answered_at + 1, $sformatf(
          "answer offered %0d cycles after the slice's", a.cycle - answered_at));
    check(a.tag == 8'hA5 && a.id == 6'd9 && a.data == {16{32'hCAFE_F00D}} && !a.error,
          "passed read answer changed on its way");

    // A FETCH WAITS FOR A PASSED WRITE OF ITS LINE
    push_pass(make(REQ_WRITE, 7, 6'd10, 8'h01));
    next_taken(t, "passed write");
    fetch_valid = 1'b1;
    fetch.entry = 5'd3;
    fetch.chunk = {LINE_W'(7), 1'b1};
    wait_cycles(4);
    check(taken.size() == 0, "fetch sent before the passed write of its line was answered");
    check(bucket_block[bucket_of(LINE_W'(7))], "bucket of a waiting fetch not blocked");
    answer(bzm_pkg::RSP_WRITE_ACK, 6'd10, t.tag, '0, 1'b0);
    next_taken(t2, "fetch");
    fetch_valid = 1'b0;
    check(
        t2.op == 3'(REQ_READ) && t2.id == 6'(OWN) && t2.tag == {3'(OWN_FETCH), 5'd3} &&
          t2.mask == '1,
        "fetch request fields");
    next_answered(a, "write answer");
    check(a.tag == 8'h01 && a.op == 2'(bzm_pkg::RSP_WRITE_ACK), "write answer");
    answer(bzm_pkg::RSP_READ_DATA, 6'(OWN), t2.tag, {16{32'h1234_5678}}, 1'b0);
    check(fill_valid && fill.entry == 5'd3 && fill.data == {16{32'h1234_5678}},
          "fill to the buffer");
    wait_cycles(2);
    check(answered.size() == 0, "fetch answer sent upstream");

    // RELEASE LIMIT: THREE OUTSTANDING CLOSE THE ROOM
    for (int i = 0; i < 3; i++) begin
      push_pass(make(REQ_RELEASE, 0, 6'd12, 8'(i)));
    end
    wait_cycles(1);
    check(!rel_room[12] && rel_room[11], "room of an id with three releases outstanding");
    next_taken(t, "first release");
    void'(taken.pop_front());
    void'(taken.pop_front());
    answer(bzm_pkg::RSP_RELEASE_ACK, 6'd12, t.tag, '0, 1'b0);
    wait_cycles(1);
    check(rel_room[12], "room not back after a release answer");
    next_answered(a, "release answer");

    // RELEASE PART: ITS ANSWER IS CONSUMED
    fence_valid = 1'b1;
    fence.scope = bzm_pkg::SCOPE_DEVICE;
    fence.own   = 1'b0;
    fence.id    = 6'd14;
    do @(posedge clk); while (!fence_ready);
    #1;
    fence_valid = 1'b0;
    next_taken(t, "release part");
    check(t.op == 3'(REQ_RELEASE) && t.id == 6'd14 && t.scope == 2'(bzm_pkg::SCOPE_DEVICE),
          "release part fields");
    answer(bzm_pkg::RSP_RELEASE_ACK, 6'd14, t.tag, '0, 1'b1);
    wait_cycles(3);
    check(fence_dones == 1 && last_fence_error, "release part answer not routed to the stage");
    check(answered.size() == 0, "release part answer sent upstream");

    // OWN RELEASE
    fence_valid = 1'b1;
    fence.own   = 1'b1;
    do @(posedge clk); while (!fence_ready);
    #1;
    fence_valid = 1'b0;
    next_taken(t, "own release");
    check(t.id == 6'(OWN) && t.tag == {3'(OWN_RELEASE), 5'd0}, "own release fields");
    answer(bzm_pkg::RSP_RELEASE_ACK, 6'(OWN), t.tag, '0, 1'b0);
    wait_cycles(2);
    check(fence_dones == 2 && !last_fence_error, "own release answer");

    // ACQUIRE PART: THE RESULT WAITS FOR THE ACQUIRE ANSWER
    alu_rsp_valid     = 1'b1;
    alu_rsp.rsp.op    = bzm_pkg::RSP_READ_DATA;
    alu_rsp.rsp.id    = 6'd20;
    alu_rsp.rsp.tag   = 8'h77;
    alu_rsp.rsp.data  = {16{32'h0000_0042}};
    alu_rsp.rsp.error = 1'b0;
    alu_rsp.acquire   = 1'b1;
    alu_rsp.scope     = bzm_pkg::SCOPE_SYSTEM;
    do @(posedge clk); while (!alu_rsp_ready);
    #1;
    alu_rsp_valid = 1'b0;
    next_taken(t, "acquire part");
    check(t.op == 3'(REQ_ACQUIRE) && t.id == 6'd20 && t.scope == 2'(bzm_pkg::SCOPE_SYSTEM),
          "acquire part fields");
    wait_cycles(1);
    check(acq_cleans == 1, "no clean drop for a SYSTEM acquire");
    wait_cycles(3);
    check(answered.size() == 0, "result sent before its acquire part was answered");
    answer(bzm_pkg::RSP_ACQUIRE_ACK, 6'd20, t.tag, '0, 1'b0);
    next_answered(a, "result after its acquire part");
    check(
        a.tag == 8'h77 && a.data == {16{32'h0000_0042}} && !a.error &&
          a.op == 2'(bzm_pkg::RSP_READ_DATA),
        "parked result fields");

    // OWN WRITE AND DROP
    write_valid = 1'b1;
    write.entry = 5'd9;
    write.chunk = {LINE_W'(30), 1'b0};
    write.mask  = 64'h0000_0000_0000_00F0;
    do @(posedge clk); while (!write_ready);
    #1;
    write_valid = 1'b0;
    next_taken(t, "unit write");
    check(
        t.op == 3'(REQ_WRITE) && t.id == 6'(OWN) && t.tag == {3'(OWN_WRITE), 5'd9} &&
          t.mask == 64'h0000_0000_0000_00F0,
        "unit write fields");
    answer(bzm_pkg::RSP_WRITE_ACK, 6'(OWN), t.tag, '0, 1'b0);
    drop_valid = 1'b1;
    drop.slot  = 5'd17;
    drop.chunk = {LINE_W'(31), 1'b1};
    do @(posedge clk); while (!drop_ready);
    #1;
    drop_valid = 1'b0;
    next_taken(t, "drop");
    check(
        t.op == 3'(REQ_DROP) && t.tag == {3'(OWN_DROP), 5'd17} && t.mask == '1 &&
          t.addr == {LINE_W'(31), 1'b1, 6'd0},
        "drop fields");
    answer(bzm_pkg::RSP_WRITE_ACK, 6'(OWN), t.tag, '0, 1'b0);
    wait_cycles(2);
    check(write_dones == 1 && drop_dones == 1 && answered.size() == 0, "own answers routed");

    // REFUSAL ANSWER AND A PASSED RELEASE WHOSE OWN RELEASE FAILED
    err_valid = 1'b1;
    err.op    = bzm_pkg::RSP_WRITE_ACK;
    err.id    = 6'd21;
    err.tag   = 8'h31;
    err.error = 1'b1;
    do @(posedge clk); while (!err_ready);
    #1;
    err_valid = 1'b0;
    next_answered(a, "refusal");
    check(a.tag == 8'h31 && a.error, "refusal fields");
    pass = make(REQ_RELEASE, 0, 6'd22, 8'h32);
    pass.rel_error = 1'b1;
    push_pass(pass);
    next_taken(t, "release with a failed own release");
    answer(bzm_pkg::RSP_RELEASE_ACK, 6'd22, t.tag, '0, 1'b0);
    next_answered(a, "release with a failed own release");
    check(a.tag == 8'h32 && a.error, "release answer without the own release's error");

    // ONE PASSED REQUEST PER CYCLE, ANSWERED ONE PER CYCLE
    taken.delete();
    answered.delete();
    pass_pushed = 0;
    for (int i = 0; i < 300; i++) begin
      pass_valid = 1'b1;
      pass       = make(REQ_READ, 100 + i, 6'(i % 60), 8'(i));
      @(posedge clk);
      #1;
      if (taken.size() != 0) begin
        t            = taken.pop_front();
        dn_rsp_valid = 1'b1;
        dn_rsp_op    = 2'(bzm_pkg::RSP_READ_DATA);
        dn_rsp_id    = t.id;
        dn_rsp_tag   = t.tag;
        dn_rsp_data  = '0;
        dn_rsp_error = 1'b0;
      end else begin
        dn_rsp_valid = 1'b0;
      end
    end
    pass_valid   = 1'b0;
    dn_rsp_valid = 1'b0;
    check(pass_pushed >= 299, $sformatf("%0d of 300 passed requests taken back to back", pass_pushed
          ));
    check(answered.size() >= 295, $sformatf("%0d answers in 300 cycles", answered.size()));

    wait_cycles(5);
    if (errors == 0) begin
      $display("PASS bzm_amo_down after %0d cycles", cycle);
    end else begin
      $display("FAIL bzm_amo_down: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #400000;
    $display("FAIL bzm_amo_down: cycle watchdog");
    $fatal(1);
  end

endmodule
