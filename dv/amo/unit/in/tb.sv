// Request stage testbench: ready timing, refusals, placement and release part steps.
module tb;
  import bzm_amo_pkg::*;

  localparam int unsigned OWN = 63;
  localparam int unsigned FAIL_LINES = 0;
  localparam logic [ADDR_W-1:0] WB_BASE = 48'h0000_0010_0000;
  localparam logic [ADDR_W-1:0] WT_BASE = 48'h0000_0020_0000;
  localparam logic [ADDR_W-1:0] ST_BASE = 48'h0000_0030_0000;
  localparam logic [ADDR_W-1:0] UC_BASE = 48'h0000_0040_0000;

  // DUT PORTS
  logic                                    clk;
  logic                                    rst_n;
  logic                                    req_valid;
  logic                                    req_ready;
  logic             [                 2:0] req_op;
  logic             [                 1:0] req_scope;
  logic             [          ADDR_W-1:0] req_addr;
  logic             [          MASK_W-1:0] req_mask;
  logic             [      CHUNK_BITS-1:0] req_data;
  logic             [      CHUNK_BITS-1:0] req_cmp;
  logic             [                 3:0] req_amo_op;
  logic             [                 2:0] req_amo_type;
  logic             [                 1:0] req_sem;
  logic             [        REQ_ID_W-1:0] req_id;
  logic             [       TXN_TAG_W-1:0] req_tag;
  logic                                    enable;
  bzm_pkg::region_t [bzm_pkg::REGIONS-1:0] regions;
  logic                                    dec_valid;
  logic                                    dec_ready;
  amo_req_t                                dec;
  logic                                    err_valid;
  logic                                    err_ready;
  rsp_t                                    err;
  logic                                    fence_valid;
  logic                                    fence_ready;
  fence_t                                  fence;
  logic                                    fence_done_valid;
  logic                                    fence_done_error;
  logic                                    flush_valid;
  logic                                    flush_ready;
  logic                                    flush_done;
  logic             [      REQUESTERS-1:0] held_ids;
  logic             [      REQUESTERS-1:0] far_busy_ids;
  logic             [      REQUESTERS-1:0] rel_room;
  logic                                    evt_refused;
  logic                                    evt_reduce;
  logic                                    evt_rel_error;

  int unsigned                             errors;
  int unsigned                             cycle;

  bzm_amo_in #(
      .AMO_OWN_ID(OWN)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_req_valid       (req_valid),
      .o_req_ready       (req_ready),
      .i_req_op          (req_op),
      .i_req_scope       (req_scope),
      .i_req_addr        (req_addr),
      .i_req_mask        (req_mask),
      .i_req_data        (req_data),
      .i_req_cmp         (req_cmp),
      .i_req_amo_op      (req_amo_op),
      .i_req_amo_type    (req_amo_type),
      .i_req_sem         (req_sem),
      .i_req_id          (req_id),
      .i_req_tag         (req_tag),
      .i_enable          (enable),
      .i_regions         (regions),
      .i_default_policy  (bzm_pkg::POLICY_WB),
      .o_dec_valid       (dec_valid),
      .i_dec_ready       (dec_ready),
      .o_dec             (dec),
      .o_err_valid       (err_valid),
      .i_err_ready       (err_ready),
      .o_err             (err),
      .o_fence_valid     (fence_valid),
      .i_fence_ready     (fence_ready),
      .o_fence           (fence),
      .i_fence_done_valid(fence_done_valid),
      .i_fence_done_error(fence_done_error),
      .o_flush_valid     (flush_valid),
      .i_flush_ready     (flush_ready),
      .i_flush_done      (flush_done),
      .i_held_ids        (held_ids),
      .i_far_busy_ids    (far_busy_ids),
      .i_rel_room        (rel_room),
      .o_evt_refused     (evt_refused),
      .o_evt_reduce      (evt_reduce),
      .o_evt_rel_error   (evt_rel_error)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  `include "check.svh"

  task automatic idle_inputs();
    req_valid    = 1'b0;
    req_op       = 3'(REQ_READ);
    req_scope    = 2'd0;
    req_addr     = WB_BASE;
    req_mask     = '1;
    req_data     = '0;
    req_cmp      = '0;
    req_amo_op   = 4'(AMO_ADD);
    req_amo_type = 3'(TYPE_U32);
    req_sem      = 2'(SEM_RELAXED);
    req_id       = 6'd1;
    req_tag      = 8'd0;
  endtask

  // offer one request and wait until it is accepted
  task automatic send(input logic [2:0] op, input logic [1:0] scope, input logic [ADDR_W-1:0] addr,
                      input logic [MASK_W-1:0] mask, input logic [3:0] amo_op,
                      input logic [2:0] amo_type, input logic [1:0] sem,
                      input logic [REQ_ID_W-1:0] id, input logic [TXN_TAG_W-1:0] tag);
    req_valid    = 1'b1;
    req_op       = op;
    req_scope    = scope;
    req_addr     = addr;
    req_mask     = mask;
    req_amo_op   = amo_op;
    req_amo_type = amo_type;
    req_sem      = sem;
    req_id       = id;
    req_tag      = tag;
    do @(posedge clk); while (!req_ready);
    #1;
    req_valid = 1'b0;
  endtask

  task automatic atomic(input logic [1:0] scope, input logic [ADDR_W-1:0] addr,
                        input logic [MASK_W-1:0] mask, input logic [3:0] amo_op,
                        input logic [2:0] amo_type, input logic [TXN_TAG_W-1:0] tag);
    send(3'(REQ_ATOMIC), scope, addr, mask, amo_op, amo_type, 2'(SEM_RELAXED), 6'd2, tag);
  endtask

  // wait for the decoded head and take it
  task automatic expect_dec(input class_e cls, input logic [TXN_TAG_W-1:0] tag, input string what);
    int unsigned waited = 0;
    while (!dec_valid && waited < 20) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check(dec_valid, {what, ": no decoded request"});
    if (dec_valid) begin
      check(dec.cls == cls, $sformatf("%s: class %0d, expected %0d", what, dec.cls, cls));
      check(dec.tag == tag, $sformatf("%s: tag %0d, expected %0d", what, dec.tag, tag));
      dec_ready = 1'b1;
      @(posedge clk);
      #1;
      dec_ready = 1'b0;
    end
  endtask

  task automatic expect_err(input bzm_pkg::rsp_op_e op, input logic [TXN_TAG_W-1:0] tag,
                            input string what);
    int unsigned waited = 0;
    while (!err_valid && waited < 20) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check(err_valid, {what, ": no error answer"});
    if (err_valid) begin
      check(err.op == op && err.tag == tag && err.error && err.data == '0, $sformatf(
            "%s: answer op %0d tag %0d error %0d", what, err.op, err.tag, err.error));
      check(!dec_valid, {what, ": refused request also decoded"});
      err_ready = 1'b1;
      @(posedge clk);
      #1;
      err_ready = 1'b0;
    end
  endtask

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function automatic bzm_pkg::region_t region(input logic [ADDR_W-1:0] base,
                                              input bzm_pkg::policy_e policy);
    bzm_pkg::region_t r;
    r.enable = 1'b1;
    r.policy = policy;
    r.base   = base[ADDR_W-1:12];
    r.limit  = base[ADDR_W-1:12] + 'hff;
    return r;
  endfunction

  initial begin
    int unsigned accepted;
    int unsigned first_ready;
    errors           = 0;
    cycle            = 0;
    rst_n            = 1'b0;
    enable           = 1'b1;
    regions          = '0;
    regions[0]       = region(WB_BASE, bzm_pkg::POLICY_WB);
    regions[1]       = region(WT_BASE, bzm_pkg::POLICY_WT);
    regions[2]       = region(ST_BASE, bzm_pkg::POLICY_STREAM);
    regions[3]       = region(UC_BASE, bzm_pkg::POLICY_UC);
    dec_ready        = 1'b0;
    err_ready        = 1'b0;
    fence_ready      = 1'b0;
    fence_done_valid = 1'b0;
    fence_done_error = 1'b0;
    flush_ready      = 1'b0;
    flush_done       = 1'b0;
    held_ids         = '0;
    far_busy_ids     = '0;
    rel_room         = '1;
    idle_inputs();

    // RESET: no transfer in reset, ready in cycle 1
    repeat (3) begin
      @(posedge clk);
      #1;
      check(!req_ready && !dec_valid && !err_valid && !fence_valid && !flush_valid,
            "output active in reset");
    end
    rst_n = 1'b1;
    first_ready = 0;
    for (int c = 0; c < 4; c++) begin
      if (req_ready && first_ready == 0) begin
        first_ready = c;
      end
      @(posedge clk);
      #1;
    end
    check(first_ready == 1, $sformatf("ready first high in cycle %0d after reset", first_ready));

    // ONE REQUEST PER CYCLE
    dec_ready = 1'b1;
    accepted  = 0;
    req_valid = 1'b1;
    req_op    = 3'(REQ_READ);
    for (int c = 0; c < 20; c++) begin
      req_tag = 8'(accepted);
      @(posedge clk);
      if (req_ready) begin
        accepted++;
      end
      #1;
    end
    req_valid = 1'b0;
    check(accepted == 20, $sformatf("%0d of 20 requests accepted back to back", accepted));
    wait_cycles(3);
    dec_ready = 1'b0;

    // STALL: ready falls once both places are full
    send(3'(REQ_READ), 2'd0, WB_BASE, '1, 4'd0, 3'd0, 2'd0, 6'd1, 8'd100);
    send(3'(REQ_WRITE), 2'd0, WB_BASE, '1, 4'd0, 3'd0, 2'd0, 6'd1, 8'd101);
    wait_cycles(1);
    check(!req_ready, "ready high with both places full");
    expect_dec(CLASS_PASS, 8'd100, "first of two");
    wait_cycles(1);
    check(req_ready, "ready low after a place was freed");
    expect_dec(CLASS_PASS, 8'd101, "second of two");

    // REFUSALS
    send(3'(REQ_READ), 2'd0, WB_BASE, '1, 4'd0, 3'd0, 2'd0, 6'(OWN), 8'd1);
    expect_err(bzm_pkg::RSP_READ_DATA, 8'd1, "read with the own id");
    send(3'(REQ_WRITE), 2'd0, WB_BASE, '1, 4'd0, 3'd0, 2'd0, 6'(OWN), 8'd2);
    expect_err(bzm_pkg::RSP_WRITE_ACK, 8'd2, "write with the own id");
    send(3'(REQ_UNKNOWN), 2'd0, WB_BASE, '1, 4'd0, 3'd0, 2'd0, 6'd3, 8'd3);
    expect_err(bzm_pkg::RSP_READ_DATA, 8'd3, "op 7");
    atomic(2'd0, WB_BASE, '1, 4'd10, 3'(TYPE_U32), 8'd4);
    expect_err(bzm_pkg::RSP_READ_DATA, 8'd4, "operation 10");
    atomic(2'd0, WB_BASE, '1, 4'(AMO_ADD), 3'd5, 8'd5);
    expect_err(bzm_pkg::RSP_READ_DATA, 8'd5, "type 5");
    atomic(2'd0, WB_BASE, '1, 4'(AMO_MIN), 3'(TYPE_F32), 8'd6);
    expect_err(bzm_pkg::RSP_READ_DATA, 8'd6, "F32 MIN");
    send(3'(REQ_REDUCE), 2'd0, WB_BASE, '1, 4'(AMO_CAS), 3'(TYPE_U32), 2'd0, 6'd2, 8'd7);
    expect_err(bzm_pkg::RSP_WRITE_ACK, 8'd7, "REDUCE CAS");
    send(3'(REQ_REDUCE), 2'd0, WB_BASE, '1, 4'(AMO_EXCH), 3'(TYPE_U32), 2'd0, 6'd2, 8'd8);
    expect_err(bzm_pkg::RSP_WRITE_ACK, 8'd8, "REDUCE EXCH");
    atomic(2'd3, WB_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32), 8'd9);
    expect_err(bzm_pkg::RSP_READ_DATA, 8'd9, "reserved scope");
    atomic(2'd0, WB_BASE, '0, 4'(AMO_ADD), 3'(TYPE_U32), 8'd10);
    expect_err(bzm_pkg::RSP_READ_DATA, 8'd10, "empty mask");
    atomic(2'd0, WB_BASE, 64'h0000_0000_0000_0007, 4'(AMO_ADD), 3'(TYPE_U32), 8'd11);
    expect_err(bzm_pkg::RSP_READ_DATA, 8'd11, "partial 32-bit lane");
    atomic(2'd0, WB_BASE, 64'h0000_0000_0000_000F, 4'(AMO_ADD), 3'(TYPE_U64), 8'd12);
    expect_err(bzm_pkg::RSP_READ_DATA, 8'd12, "partial 64-bit lane");
    enable = 1'b0;
    atomic(2'd0, WB_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32), 8'd13);
    expect_err(bzm_pkg::RSP_READ_DATA, 8'd13, "atomic while disabled");
    enable = 1'b1;
    wait_cycles(1);
    check(!dec_valid && !err_valid, "a refused request left twice");

    // WHOLE LANES ARE TAKEN
    atomic(2'd0, WB_BASE, 64'hFF00_0000_0000_00F0, 4'(AMO_ADD), 3'(TYPE_U32), 8'd20);
    expect_dec(CLASS_LOCAL, 8'd20, "two whole 32-bit lanes");
    atomic(2'd0, WB_BASE, 64'hFF00_0000_0000_FF00, 4'(AMO_CAS), 3'(TYPE_S64), 8'd21);
    expect_dec(CLASS_LOCAL, 8'd21, "two whole 64-bit lanes");

    // PLACEMENT
    atomic(2'(bzm_pkg::SCOPE_DIE), WB_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32), 8'd30);
    expect_dec(CLASS_LOCAL, 8'd30, "write-back DIE");
    atomic(2'(bzm_pkg::SCOPE_SYSTEM), WB_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32), 8'd31);
    expect_dec(CLASS_LOCAL, 8'd31, "write-back SYSTEM");
    atomic(2'(bzm_pkg::SCOPE_DIE), WT_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32), 8'd32);
    expect_dec(CLASS_LOCAL, 8'd32, "write-through DIE");
    atomic(2'(bzm_pkg::SCOPE_DEVICE), WT_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32), 8'd33);
    expect_dec(CLASS_FAR, 8'd33, "write-through DEVICE");
    atomic(2'(bzm_pkg::SCOPE_DIE), ST_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32), 8'd34);
    expect_dec(CLASS_LOCAL, 8'd34, "streaming DIE");
    atomic(2'(bzm_pkg::SCOPE_SYSTEM), ST_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32), 8'd35);
    expect_dec(CLASS_FAR, 8'd35, "streaming SYSTEM");
    atomic(2'(bzm_pkg::SCOPE_DIE), UC_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32), 8'd36);
    expect_dec(CLASS_FAR, 8'd36, "uncached DIE");
    atomic(2'(bzm_pkg::SCOPE_DEVICE), UC_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32), 8'd37);
    expect_dec(CLASS_FAR, 8'd37, "uncached DEVICE");

    // RELEASE PART OF A DEVICE ATOMIC
    held_ids[2] = 1'b1;
    send(3'(REQ_ATOMIC), 2'(bzm_pkg::SCOPE_DEVICE), WT_BASE, '1, 4'(AMO_EXCH), 3'(TYPE_U32),
         2'(SEM_ACQ_REL), 6'd2, 8'd40);
    wait_cycles(4);
    check(!fence_valid && !dec_valid, "release sent while the requester has held requests");
    held_ids[2] = 1'b0;
    wait_cycles(2);
    check(fence_valid && !fence.own && fence.id == 6'd2 && fence.scope == bzm_pkg::SCOPE_DEVICE,
          "requester release of the release part");
    fence_ready = 1'b1;
    wait_cycles(1);
    fence_ready = 1'b0;
    wait_cycles(2);
    check(!flush_valid && !dec_valid, "went on before the requester release was answered");
    fence_done_valid = 1'b1;
    wait_cycles(1);
    fence_done_valid = 1'b0;
    wait_cycles(1);
    check(flush_valid, "no flush for a DEVICE release part");
    flush_ready = 1'b1;
    wait_cycles(1);
    flush_ready = 1'b0;
    rel_room[OWN] = 1'b0;
    flush_done = 1'b1;
    wait_cycles(1);
    flush_done = 1'b0;
    wait_cycles(3);
    check(!fence_valid, "own release sent with three outstanding");
    rel_room[OWN] = 1'b1;
    wait_cycles(1);
    check(fence_valid && fence.own && fence.id == 6'(OWN), "own release of the release part");
    fence_ready = 1'b1;
    wait_cycles(1);
    fence_ready = 1'b0;
    fence_done_valid = 1'b1;
    wait_cycles(1);
    fence_done_valid = 1'b0;
    expect_dec(CLASS_FAR, 8'd40, "atomic after its release part");

    // RELEASE PART THAT FAILS
    send(3'(REQ_REDUCE), 2'(bzm_pkg::SCOPE_DIE), WB_BASE, '1, 4'(AMO_ADD), 3'(TYPE_U32),
         2'(SEM_RELEASE), 6'd4, 8'd41);
    wait_cycles(3);
    check(fence_valid && fence.id == 6'd4, "release of a DIE release part");
    fence_ready = 1'b1;
    wait_cycles(1);
    fence_ready      = 1'b0;
    fence_done_valid = 1'b1;
    fence_done_error = 1'b1;
    wait_cycles(1);
    fence_done_valid = 1'b0;
    fence_done_error = 1'b0;
    expect_err(bzm_pkg::RSP_WRITE_ACK, 8'd41, "reduction whose release failed");

    // PLAIN RELEASE AT DIE WAITS FOR FAR ATOMICS AND ROOM
    far_busy_ids[5] = 1'b1;
    rel_room[5] = 1'b0;
    send(3'(REQ_RELEASE), 2'(bzm_pkg::SCOPE_DIE), '0, '0, 4'd0, 3'd0, 2'd0, 6'd5, 8'd42);
    wait_cycles(4);
    check(!dec_valid && !fence_valid && !flush_valid, "plain release went on too early");
    far_busy_ids[5] = 1'b0;
    wait_cycles(4);
    check(!dec_valid, "plain release passed with three releases outstanding");
    rel_room[5] = 1'b1;
    expect_dec(CLASS_PASS, 8'd42, "plain DIE release");

    // PLAIN DIE RELEASE IS OFFERED IN THE CYCLE AFTER ITS ACCEPTANCE, AS A READ IS
    // Each send returns one step into the cycle after the acceptance.
    send(3'(REQ_READ), 2'd0, WB_BASE, '1, 4'd0, 3'd0, 2'd0, 6'd8, 8'd44);
    check(dec_valid && dec.tag == 8'd44, "read not offered in the cycle after its acceptance");
    expect_dec(CLASS_PASS, 8'd44, "read before a plain release");
    send(3'(REQ_RELEASE), 2'(bzm_pkg::SCOPE_DIE), '0, '0, 4'd0, 3'd0, 2'd0, 6'd8, 8'd45);
    check(dec_valid && dec.tag == 8'd45,
          "plain DIE release not offered in the cycle after its acceptance");
    repeat (3) begin
      wait_cycles(1);
      check(dec_valid && dec.tag == 8'd45 && dec.op == REQ_RELEASE && !dec.rel_error,
            "plain DIE release withdrawn or changed while I2 was not ready");
    end
    check(!fence_valid && !flush_valid, "plain DIE release sent a release or flush of its own");
    expect_dec(CLASS_PASS, 8'd45, "plain DIE release");
    send(3'(REQ_RELEASE), 2'(bzm_pkg::SCOPE_DIE), '0, '0, 4'd0, 3'd0, 2'd0, 6'd8, 8'd46);
    check(dec_valid && dec.tag == 8'd46, "second plain DIE release not offered at once");
    expect_dec(CLASS_PASS, 8'd46, "second plain DIE release");

    // PLAIN SYSTEM RELEASE WITH A FAILED OWN RELEASE
    send(3'(REQ_RELEASE), 2'(bzm_pkg::SCOPE_SYSTEM), '0, '0, 4'd0, 3'd0, 2'd0, 6'd6, 8'd43);
    wait_cycles(3);
    check(flush_valid && !fence_valid, "plain SYSTEM release starts with the flush");
    flush_ready = 1'b1;
    wait_cycles(1);
    flush_ready = 1'b0;
    flush_done  = 1'b1;
    wait_cycles(1);
    flush_done = 1'b0;
    wait_cycles(1);
    check(fence_valid && fence.own, "own release of a plain SYSTEM release");
    fence_ready = 1'b1;
    wait_cycles(1);
    fence_ready      = 1'b0;
    fence_done_valid = 1'b1;
    fence_done_error = 1'b1;
    wait_cycles(1);
    fence_done_valid = 1'b0;
    fence_done_error = 1'b0;
    check(dec_valid && dec.rel_error, "plain release not marked for its own release error");
    expect_dec(CLASS_PASS, 8'd43, "plain SYSTEM release");

    wait_cycles(5);
    if (errors == 0) begin
      $display("PASS bzm_amo_in after %0d cycles", cycle);
    end else begin
      $display("FAIL bzm_amo_in: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #200000;
    $display("FAIL bzm_amo_in: cycle watchdog");
    $fatal(1);
  end

endmodule
