// Slice side under random traffic: every answer once, tags unique, unit requests after passed ones.
module tb;
  import bzm_amo_pkg::*;

  localparam int unsigned FAIL_LINES = 19;
  localparam int unsigned OWN = 63;
  localparam int unsigned LINES = 8;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DRAIN_LIMIT = 5000;

  // one request at the slice, waiting for its answer
  typedef struct {
    logic [2:0]           op;
    logic [REQ_ID_W-1:0]  id;
    logic [TXN_TAG_W-1:0] tag;
    logic [LINE_W-1:0]    line;
    int unsigned          due;
  } at_slice_t;

  `include "down_dut.svh"

  int unsigned errors;
  int unsigned cycle;
  int unsigned seed;
  logic stop;
  at_slice_t at_slice[$];
  int unsigned expected[int unsigned];  // upstream answers still owed, by id and tag
  int unsigned owed;
  int unsigned answered;
  int unsigned plain_out[int unsigned];  // passed plain requests at the slice per line
  int unsigned releases[int unsigned];  // releases at the slice per id
  logic tag_out[int unsigned];  // outstanding tags of requester ids
  logic part_waiting;
  int unsigned fetch_out;
  int unsigned write_out;
  int unsigned drop_out;
  int unsigned parked;
  logic [TXN_TAG_W-1:0] next_tag[REQUESTERS];

  `include "check.svh"

  function automatic int unsigned key(input logic [REQ_ID_W-1:0] id,
                                      input logic [TXN_TAG_W-1:0] tag);
    return {id, tag};
  endfunction

  function automatic logic [LINE_W-1:0] line_at(input int unsigned n);
    return LINE_W'(n * 64 + 5);  // lines of one bucket collide on purpose half the time
  endfunction

  // new upstream tag of a requester, unique while it is owed
  function automatic logic [TXN_TAG_W-1:0] new_tag(input logic [REQ_ID_W-1:0] id);
    next_tag[id] = next_tag[id] + 1'b1;
    return next_tag[id];
  endfunction

  // SLICE MODEL
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // requests taken
      if (dn_req_valid && dn_req_ready) begin
        at_slice_t a;
        logic [LINE_W-1:0] line;
        line = dn_req_addr[ADDR_W-1:7];
        if (dn_req_id == 6'(OWN)) begin
          if (dn_req_op inside {3'(REQ_READ), 3'(REQ_WRITE), 3'(REQ_DROP)}) begin
            check(!plain_out.exists(line) || plain_out[line] == 0, $sformatf(
                  "unit op %0d of line %0h sent with %0d passed requests unanswered",
                  dn_req_op,
                  line,
                  plain_out.exists(
                      line
                  ) ? plain_out[line] : 0
                  ));
          end
        end else begin
          check(!tag_out.exists(dn_req_tag), $sformatf("tag %0d given to two requests", dn_req_tag
                ));
          tag_out[dn_req_tag] = 1'b1;
          if (dn_req_op inside {3'(REQ_READ), 3'(REQ_WRITE), 3'(REQ_DROP)}) begin
            plain_out[line] = plain_out.exists(line) ? plain_out[line] + 1 : 1;
          end
        end
        if (dn_req_op == 3'(REQ_RELEASE)) begin
          releases[dn_req_id] = releases.exists(dn_req_id) ? releases[dn_req_id] + 1 : 1;
          check(releases[dn_req_id] <= 3, $sformatf("fourth release of id %0d", dn_req_id));
        end
        a.op   = dn_req_op;
        a.id   = dn_req_id;
        a.tag  = dn_req_tag;
        a.line = line;
        a.due  = cycle + 2 + $urandom % 30;
        at_slice.push_back(a);
      end

      // answer taken
      if (dn_rsp_valid && dn_rsp_ready) begin
        at_slice_t a;
        int found;
        found = -1;
        foreach (at_slice[i]) begin
          if (found < 0 && at_slice[i].id == dn_rsp_id && at_slice[i].tag == dn_rsp_tag) begin
            found = i;
          end
        end
        a = at_slice[found];
        at_slice.delete(found);
        if (a.id != 6'(OWN)) begin
          tag_out.delete(a.tag);
          if (a.op inside {3'(REQ_READ), 3'(REQ_WRITE), 3'(REQ_DROP)}) begin
            plain_out[a.line] = plain_out[a.line] - 1;
          end
        end
        if (a.op == 3'(REQ_RELEASE)) begin
          releases[a.id] = releases[a.id] - 1;
        end
      end

      // next answer: any request whose time has come
      if (!(dn_rsp_valid && !dn_rsp_ready)) begin
        int pick;
        pick = -1;
        foreach (at_slice[i]) begin
          if (pick < 0 && at_slice[i].due <= cycle && !(dn_rsp_valid && at_slice[i].id == dn_rsp_id &&
                                                       at_slice[i].tag == dn_rsp_tag)) begin
            pick = i;
          end
        end
        if (pick >= 0 && $urandom % 4 != 0) begin
          dn_rsp_valid <= 1'b1;
          dn_rsp_id    <= at_slice[pick].id;
          dn_rsp_tag   <= at_slice[pick].tag;
          dn_rsp_error <= $urandom % 20 == 0;
          case (at_slice[pick].op)
            3'(REQ_READ):    dn_rsp_op <= 2'(bzm_pkg::RSP_READ_DATA);
            3'(REQ_ACQUIRE): dn_rsp_op <= 2'(bzm_pkg::RSP_ACQUIRE_ACK);
            3'(REQ_RELEASE): dn_rsp_op <= 2'(bzm_pkg::RSP_RELEASE_ACK);
            default:         dn_rsp_op <= 2'(bzm_pkg::RSP_WRITE_ACK);
          endcase
        end else begin
          dn_rsp_valid <= 1'b0;
        end
      end

      dn_req_ready <= $urandom % 5 != 0;
      rsp_ready    <= $urandom % 4 != 0;
      fill_ready   <= $urandom % 3 != 0;
    end
  end

  // UPSTREAM CHECK
  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      int unsigned k;
      k = key(rsp_id, rsp_tag);
      check(expected.exists(k), $sformatf("upstream answer id %0d tag %0d not owed", rsp_id, rsp_tag
            ));
      if (expected.exists(k)) begin
        expected.delete(k);
        answered++;
      end
    end
    if (rst_n && fence_done_valid) begin
      check(part_waiting, "release part answer with none sent");
      part_waiting = 1'b0;
    end
    if (rst_n && fetch_valid && fetch_ready) fetch_out++;
    if (rst_n && write_valid && write_ready) write_out++;
    if (rst_n && drop_valid && drop_ready) drop_out++;
    if (rst_n && fill_valid && fill_ready) fetch_out--;
    if (rst_n && write_done_valid) write_out--;
    if (rst_n && drop_done_valid) drop_out--;
  end

  // SOURCES
  // Each source offers a new item once its last one was taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_valid     <= 1'b0;
      fence_valid    <= 1'b0;
      err_valid      <= 1'b0;
      hold_rsp_valid <= 1'b0;
      alu_rsp_valid  <= 1'b0;
      far_rsp_valid  <= 1'b0;
      fetch_valid    <= 1'b0;
      write_valid    <= 1'b0;
      drop_valid     <= 1'b0;
    end else begin
      if ((!pass_valid || pass_ready) && !stop && $urandom % 3 != 0) begin
        amo_req_t r;
        logic [REQ_ID_W-1:0] id;
        id      = 6'($urandom % 16);
        r       = '0;
        r.cls   = CLASS_PASS;
        r.chunk = {line_at($urandom % LINES), 1'($urandom)};
        r.mask  = '1;
        r.id    = id;
        r.tag   = new_tag(id);
        case ($urandom % 6)
          0: r.op = REQ_WRITE;
          1: r.op = REQ_DROP;
          2: r.op = REQ_ACQUIRE;
          3:
          r.op = (rel_room[id] && !(pass_valid && pass.op == REQ_RELEASE)) ? REQ_RELEASE : REQ_READ;
          default: r.op = REQ_READ;
        endcase
        r.rel_error = r.op == REQ_RELEASE && $urandom % 8 == 0;
        pass_valid <= 1'b1;
        pass       <= r;
        expected[key(id, r.tag)] = 1;
        owed++;
      end else if (pass_valid && pass_ready) begin
        pass_valid <= 1'b0;
      end

      if (fence_valid && fence_ready) begin
        fence_valid <= 1'b0;
      end else if (!fence_valid && !part_waiting && !stop && $urandom % 50 == 0) begin
        fence_t f;
        f.own   = $urandom % 2;
        f.id    = 6'(20 + $urandom % 4);
        f.scope = bzm_pkg::SCOPE_DEVICE;
        if (rel_room[f.own?6'(OWN) : f.id]) begin
          fence_valid <= 1'b1;
          fence       <= f;
          part_waiting = 1'b1;
        end
      end

      if (err_valid && err_ready) begin
        err_valid <= 1'b0;
      end else if (!err_valid && !stop && $urandom % 20 == 0) begin
        rsp_t e;
        e       = '0;
        e.id    = 6'(30 + $urandom % 4);
        e.tag   = new_tag(e.id);
        e.error = 1'b1;
        err_valid <= 1'b1;
        err       <= e;
        expected[key(e.id, e.tag)] = 1;
        owed++;
      end

      if (hold_rsp_valid && hold_rsp_ready) begin
        hold_rsp_valid <= 1'b0;
      end else if (!hold_rsp_valid && !stop && $urandom % 30 == 0) begin
        rsp_t e;
        e       = '0;
        e.id    = 6'(34 + $urandom % 4);
        e.tag   = new_tag(e.id);
        e.error = 1'b1;
        hold_rsp_valid <= 1'b1;
        hold_rsp       <= e;
        expected[key(e.id, e.tag)] = 1;
        owed++;
      end

      if (alu_rsp_valid && alu_rsp_ready) begin
        alu_rsp_valid <= 1'b0;
      end else if (!alu_rsp_valid && !stop && $urandom % 3 == 0) begin
        amo_rsp_t a;
        a         = '0;
        a.rsp.id  = 6'(40 + $urandom % 8);
        a.rsp.tag = new_tag(a.rsp.id);
        a.acquire = $urandom % 6 == 0;
        a.scope   = bzm_pkg::scope_e'($urandom % 3);
        alu_rsp_valid <= 1'b1;
        alu_rsp       <= a;
        expected[key(a.rsp.id, a.rsp.tag)] = 1;
        owed++;
      end

      if (far_rsp_valid && far_rsp_ready) begin
        far_rsp_valid <= 1'b0;
      end else if (!far_rsp_valid && !stop && $urandom % 8 == 0) begin
        amo_rsp_t a;
        a         = '0;
        a.rsp.id  = 6'(48 + $urandom % 8);
        a.rsp.tag = new_tag(a.rsp.id);
        a.acquire = $urandom % 4 == 0;
        far_rsp_valid <= 1'b1;
        far_rsp       <= a;
        expected[key(a.rsp.id, a.rsp.tag)] = 1;
        owed++;
      end

      if (fetch_valid && fetch_ready) begin
        fetch_valid <= 1'b0;
      end else if (!fetch_valid && !stop && $urandom % 25 == 0) begin
        fetch_valid <= 1'b1;
        fetch.entry <= 5'($urandom);
        fetch.chunk <= {line_at($urandom % LINES), 1'($urandom)};
      end

      if (write_valid && write_ready) begin
        write_valid <= 1'b0;
      end else if (!write_valid && !stop && $urandom % 25 == 0) begin
        write_valid <= 1'b1;
        write.entry <= 5'($urandom);
        write.chunk <= {line_at($urandom % LINES), 1'($urandom)};
        write.mask  <= 64'hF;
      end

      if (drop_valid && drop_ready) begin
        drop_valid <= 1'b0;
      end else if (!drop_valid && !stop && $urandom % 40 == 0) begin
        drop_valid <= 1'b1;
        drop.slot  <= 5'($urandom);
        drop.chunk <= {line_at($urandom % LINES), 1'($urandom)};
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
    errors       = 0;
    cycle        = 0;
    owed         = 0;
    answered     = 0;
    part_waiting = 1'b0;
    fetch_out    = 0;
    write_out    = 0;
    drop_out     = 0;
    stop         = 1'b0;
    for (int r = 0; r < REQUESTERS; r++) begin
      next_tag[r] = '0;
    end
    rst_n        = 1'b0;
    dn_req_ready = 1'b1;
    dn_rsp_valid = 1'b0;
    dn_rsp_op    = '0;
    dn_rsp_id    = '0;
    dn_rsp_tag   = '0;
    dn_rsp_data  = '0;
    dn_rsp_error = 1'b0;
    rsp_ready    = 1'b1;
    fill_ready   = 1'b1;
    fence        = '0;
    err          = '0;
    hold_rsp     = '0;
    alu_rsp      = '0;
    far_rsp      = '0;
    fetch        = '0;
    write        = '0;
    drop         = '0;
    pass         = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    #1;
    stop   = 1'b1;
    waited = 0;
    while ((expected.size() != 0 || at_slice.size() != 0 || part_waiting || fetch_valid ||
            write_valid || drop_valid || pass_valid || fence_valid || fill_valid) &&
           waited < DRAIN_LIMIT) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check(expected.size() == 0, $sformatf("%0d upstream answers never given", expected.size()));
    check(at_slice.size() == 0, $sformatf("%0d slice requests never answered", at_slice.size()));
    check(!part_waiting, "release part never answered");
    check(fetch_out == 0 && write_out == 0 && drop_out == 0, "own answers not routed");

    if (errors == 0) begin
      $display("PASS bzm_amo_down random: %0d upstream answers, %0d cycles", answered, cycle);
    end else begin
      $display("FAIL bzm_amo_down random: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
