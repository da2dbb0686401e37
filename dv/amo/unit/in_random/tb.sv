// Request stage under random traffic: order, decode against a reference, release part steps.
module tb;
  import bzm_amo_pkg::*;

  localparam int unsigned OWN = 63;
  localparam int unsigned FAIL_LINES = 19;
  localparam int unsigned REQUESTS = 3000;
  localparam logic [ADDR_W-1:0] WB_BASE = 48'h0000_0010_0000;
  localparam logic [ADDR_W-1:0] WT_BASE = 48'h0000_0020_0000;
  localparam logic [ADDR_W-1:0] UC_BASE = 48'h0000_0040_0000;

  // what the stage must do with one request
  typedef struct {
    logic [REQ_ID_W-1:0]  id;
    logic [TXN_TAG_W-1:0] tag;
    logic                 refused;
    bzm_pkg::rsp_op_e     rsp_op;
    class_e               cls;
    logic                 release_part;
    logic                 atomic;
    logic                 wide;
  } expect_t;

  // DUT PORTS
  logic                                    clk;
  logic                                    rst_n;
  logic                                    req_valid;
  logic                                    req_ready;
  logic             [                 2:0] req_op;
  logic             [                 1:0] req_scope;
  logic             [          ADDR_W-1:0] req_addr;
  logic             [          MASK_W-1:0] req_mask;
  logic             [                 3:0] req_amo_op;
  logic             [                 2:0] req_amo_type;
  logic             [                 1:0] req_sem;
  logic             [        REQ_ID_W-1:0] req_id;
  logic             [       TXN_TAG_W-1:0] req_tag;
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

  int unsigned                             errors;
  int unsigned                             cycle;
  int unsigned                             seed;
  int unsigned                             sent;
  int unsigned                             left;
  expect_t                                 queue                                     [$];
  // release part progress of the head, as seen at the ports
  logic                                    requester_release_done;
  logic                                    requester_release_error;
  logic                                    flush_seen;
  logic                                    flush_finished;
  logic                                    own_release_done;
  logic                                    own_release_error;
  int unsigned                             fence_due;
  logic                                    fence_out;
  logic                                    fence_out_own;
  int unsigned                             flush_due;
  logic                                    flush_out;
  int unsigned                             parts;
  logic                                    took;  // the offered request was accepted
  int unsigned                             refusals;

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
      .i_req_data        ('0),
      .i_req_cmp         ('0),
      .i_req_amo_op      (req_amo_op),
      .i_req_amo_type    (req_amo_type),
      .i_req_sem         (req_sem),
      .i_req_id          (req_id),
      .i_req_tag         (req_tag),
      .i_enable          (1'b1),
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
      .o_evt_refused     (),
      .o_evt_reduce      (),
      .o_evt_rel_error   ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  `include "check.svh"

  // REFERENCE DECODE
  function automatic expect_t reference(
      input logic [2:0] op, input logic [1:0] scope, input logic [ADDR_W-1:0] addr,
      input logic [MASK_W-1:0] mask, input logic [3:0] amo_op, input logic [2:0] amo_type,
      input logic [1:0] sem, input logic [REQ_ID_W-1:0] id, input logic [TXN_TAG_W-1:0] tag);
    expect_t e;
    logic atomic;
    logic whole;
    int unsigned lane_bytes;
    bzm_pkg::policy_e policy;
    atomic = op == 3'(REQ_ATOMIC) || op == 3'(REQ_REDUCE);
    lane_bytes = (amo_type == 3'(TYPE_U64) || amo_type == 3'(TYPE_S64)) ? 8 : 4;
    whole = 1'b1;
    for (int b = 0; b < MASK_W; b += lane_bytes) begin
      int unsigned set;
      set = 0;
      for (int i = 0; i < lane_bytes; i++) begin
        set += mask[b+i];
      end
      if (set != 0 && set != lane_bytes) begin
        whole = 1'b0;
      end
    end
    e.id = id;
    e.tag = tag;
    e.atomic = atomic;
    e.refused = id == 6'(OWN) || op == 3'd7 ||
                (atomic && (amo_op > 4'd9 || amo_type > 3'd4 || (amo_type == 3'd4 && amo_op != 4'd0) ||
                            (op == 3'(REQ_REDUCE) && (amo_op == 4'd8 || amo_op == 4'd9)) ||
                            scope == 2'd3 || mask == '0 || !whole));
    case (op)
      3'(REQ_WRITE), 3'(REQ_DROP), 3'(REQ_REDUCE): e.rsp_op = bzm_pkg::RSP_WRITE_ACK;
      3'(REQ_ACQUIRE): e.rsp_op = bzm_pkg::RSP_ACQUIRE_ACK;
      3'(REQ_RELEASE): e.rsp_op = bzm_pkg::RSP_RELEASE_ACK;
      default: e.rsp_op = bzm_pkg::RSP_READ_DATA;
    endcase
    if (addr[ADDR_W-1:20] == WB_BASE[ADDR_W-1:20]) policy = bzm_pkg::POLICY_WB;
    else if (addr[ADDR_W-1:20] == WT_BASE[ADDR_W-1:20]) policy = bzm_pkg::POLICY_WT;
    else if (addr[ADDR_W-1:20] == UC_BASE[ADDR_W-1:20]) policy = bzm_pkg::POLICY_UC;
    else policy = bzm_pkg::POLICY_WB;
    if (e.refused) e.cls = CLASS_ERROR;
    else if (!atomic) e.cls = CLASS_PASS;
    else if (policy == bzm_pkg::POLICY_WB || (scope == 2'd0 && policy != bzm_pkg::POLICY_UC))
      e.cls = CLASS_LOCAL;
    else e.cls = CLASS_FAR;
    e.release_part = !e.refused && (op == 3'(REQ_RELEASE) || (atomic && sem[1]));
    e.wide = scope == 2'd1 || scope == 2'd2;
    return e;
  endfunction

  // ENVIRONMENT AND CHECKS
  always @(posedge clk) begin
    cycle            <= cycle + 1;
    fence_done_valid <= 1'b0;
    fence_done_error <= 1'b0;
    flush_done       <= 1'b0;
    if (rst_n) begin
      if (req_valid && req_ready) begin
        took = 1'b1;
        queue.push_back(reference(
                        req_op,
                        req_scope,
                        req_addr,
                        req_mask,
                        req_amo_op,
                        req_amo_type,
                        req_sem,
                        req_id,
                        req_tag
                        ));
      end

      // a fence taken is answered later, at most one at a time
      if (fence_valid && fence_ready) begin
        check(!fence_out, "second release sent while one is unanswered");
        check(queue.size() != 0 && queue[0].release_part, "release sent for a head without a part");
        if (queue.size() != 0) begin
          if (fence.own) begin
            check(queue[0].wide && flush_finished, "own release before the flush was done");
            check(fence.id == 6'(OWN), "own release without the own id");
          end else begin
            check(queue[0].atomic && fence.id == queue[0].id,
                  "requester release for a head that is not its atomic");
          end
          check(!held_ids[queue[0].id] && !far_busy_ids[queue[0].id],
                "release sent while the requester has held or far requests");
        end
        fence_out     = 1'b1;
        fence_out_own = fence.own;
        fence_due     = cycle + 1 + $urandom % 10;
      end
      if (fence_out && cycle >= fence_due) begin
        logic e;
        e = $urandom % 6 == 0;
        fence_done_valid <= 1'b1;
        fence_done_error <= e;
        fence_out = 1'b0;
        if (fence_out_own) begin
          own_release_done  = 1'b1;
          own_release_error = e;
        end else begin
          requester_release_done  = 1'b1;
          requester_release_error = e;
        end
      end
      if (flush_valid && flush_ready) begin
        check(queue.size() != 0 && queue[0].release_part && queue[0].wide,
              "flush for a head that does not need one");
        flush_seen = 1'b1;
        flush_out  = 1'b1;
        flush_due  = cycle + 1 + $urandom % 8;
      end
      if (flush_out && cycle >= flush_due) begin
        flush_done <= 1'b1;
        flush_out      = 1'b0;
        flush_finished = 1'b1;
      end

      // the head leaves
      if ((dec_valid && dec_ready) || (err_valid && err_ready)) begin
        expect_t e;
        check(queue.size() != 0, "a request left that was never accepted");
        if (queue.size() != 0) begin
          e = queue.pop_front();
          left++;
          if (dec_valid) begin
            check(!e.refused && dec.tag == e.tag && dec.id == e.id && dec.cls == e.cls, $sformatf(
                  "head tag %0d left as class %0d, expected tag %0d class %0d refused %0d",
                  dec.tag,
                  dec.cls,
                  e.tag,
                  e.cls,
                  e.refused
                  ));
            if (e.release_part) begin
              parts++;
              check(!(e.atomic && (requester_release_error || own_release_error)),
                    "atomic performed although its release part failed");
              check(!e.atomic || requester_release_done, "atomic left before its release");
              check(!e.wide || own_release_done, "wide release part left before its own release");
              check(!e.atomic || dec.rel_error == 1'b0, "atomic marked with a release error");
              check(e.atomic || dec.rel_error == (e.wide && own_release_error),
                    "plain release carries the wrong own release error");
              check(e.atomic || rel_room[e.id], "plain release passed with three outstanding");
            end
          end else begin
            refusals += e.refused;
            check(
                e.refused || (e.release_part && e.atomic &&
                                (requester_release_error || own_release_error)),
                $sformatf("tag %0d answered with error, not refused", err.tag));
            check(
                err.op == e.rsp_op && err.tag == e.tag && err.id == e.id && err.error &&
                  err.data == '0,
                "error answer fields");
          end
        end
        requester_release_done  = 1'b0;
        requester_release_error = 1'b0;
        own_release_done        = 1'b0;
        own_release_error       = 1'b0;
        flush_seen              = 1'b0;
        flush_finished          = 1'b0;
      end

      dec_ready   <= $urandom % 4 != 0;
      err_ready   <= $urandom % 3 != 0;
      fence_ready <= $urandom % 3 != 0;
      flush_ready <= $urandom % 2 != 0;
      // While a release part waits at the head, its requester can gain no held or far
      // request and no release, because every later request of it waits behind the head.
      begin
        logic [REQUESTERS-1:0] held;
        logic [REQUESTERS-1:0] busy;
        logic [REQUESTERS-1:0] room;
        held = $urandom % 3 == 0 ? REQUESTERS'(1) << ($urandom % 8) : '0;
        busy = $urandom % 4 == 0 ? REQUESTERS'(1) << ($urandom % 8) : '0;
        room = $urandom % 5 == 0 ? ~(REQUESTERS'(1) << ($urandom % 8)) &
                                   ~(REQUESTERS'(1) << OWN) : '1;
        if (queue.size() != 0 && queue[0].release_part) begin
          held[queue[0].id] = held[queue[0].id] && held_ids[queue[0].id];
          busy[queue[0].id] = busy[queue[0].id] && far_busy_ids[queue[0].id];
          room[queue[0].id] = room[queue[0].id] || rel_room[queue[0].id];
          room[OWN]         = room[OWN] || rel_room[OWN];
        end
        held_ids     <= held;
        far_busy_ids <= busy;
        rel_room     <= room;
      end
    end
  end

  initial begin
    int unsigned waited;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);
    errors                  = 0;
    cycle                   = 0;
    sent                    = 0;
    left                    = 0;
    parts                   = 0;
    refusals                = 0;
    took                    = 1'b0;
    fence_out               = 1'b0;
    flush_out               = 1'b0;
    requester_release_done  = 1'b0;
    requester_release_error = 1'b0;
    own_release_done        = 1'b0;
    own_release_error       = 1'b0;
    flush_seen              = 1'b0;
    flush_finished          = 1'b0;
    rst_n                   = 1'b0;
    req_valid               = 1'b0;
    dec_ready               = 1'b1;
    err_ready               = 1'b1;
    fence_ready             = 1'b1;
    flush_ready             = 1'b1;
    held_ids                = '0;
    far_busy_ids            = '0;
    rel_room                = '1;
    regions                 = '0;
    regions[0].enable       = 1'b1;
    regions[0].policy       = bzm_pkg::POLICY_WB;
    regions[0].base         = WB_BASE[ADDR_W-1:12];
    regions[0].limit        = WB_BASE[ADDR_W-1:12] + 'hff;
    regions[1].enable       = 1'b1;
    regions[1].policy       = bzm_pkg::POLICY_WT;
    regions[1].base         = WT_BASE[ADDR_W-1:12];
    regions[1].limit        = WT_BASE[ADDR_W-1:12] + 'hff;
    regions[2].enable       = 1'b1;
    regions[2].policy       = bzm_pkg::POLICY_UC;
    regions[2].base         = UC_BASE[ADDR_W-1:12];
    regions[2].limit        = UC_BASE[ADDR_W-1:12] + 'hff;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // requests are driven after the falling edge, so ready is read between edges
    while (sent < REQUESTS) begin
      @(negedge clk);
      if (!req_valid || took) begin
        if (took) begin
          sent++;
          took = 1'b0;
        end
        if ($urandom % 3 != 0 && sent < REQUESTS) begin
          logic [2:0] base;
          req_valid      = 1'b1;
          req_op         = 3'($urandom % 8);
          req_scope      = 2'($urandom % 4 == 3 ? ($urandom % 2 == 0 ? 3 : 0) : $urandom % 3);
          base           = 3'($urandom % 3);
          req_addr       = base == 0 ? WB_BASE : (base == 1 ? WT_BASE : UC_BASE);
          req_addr[19:6] = 14'($urandom);
          req_amo_op     = $urandom % 8 == 0 ? 4'($urandom % 16) : 4'($urandom % 10);
          req_amo_type   = $urandom % 8 == 0 ? 3'($urandom % 8) : 3'($urandom % 5);
          if (req_amo_type == 3'(TYPE_F32) && $urandom % 2 == 0) begin
            req_amo_op = 4'(AMO_ADD);
          end
          req_sem  = 2'($urandom % 4);
          req_mask = $urandom % 6 == 0 ? {$urandom, $urandom} : {8{8'hFF}} >> (8 * ($urandom % 8));
          req_id   = $urandom % 30 == 0 ? 6'(OWN) : 6'($urandom % 8);
          req_tag  = 8'(sent);
        end else begin
          req_valid = 1'b0;
        end
      end
    end
    while (req_valid && !took) begin
      @(negedge clk);
    end
    if (took) begin
      sent++;
      took = 1'b0;
    end
    req_valid = 1'b0;
    waited = 0;
    while (left < sent && waited < 2000) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check(left == sent, $sformatf("%0d of %0d requests left the stage", left, sent));
    check(queue.size() == 0, "requests left in the reference queue");

    if (errors == 0) begin
      $display(
          "PASS bzm_amo_in random: %0d requests, %0d refused, %0d with release parts, %0d cycles",
          sent, refusals, parts, cycle);
    end else begin
      $display("FAIL bzm_amo_in random: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
