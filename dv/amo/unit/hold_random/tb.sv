// Conflict check and hold queue under random traffic: every request leaves once, in line order.
module tb;
  import bzm_amo_pkg::*;

  localparam int unsigned FAIL_LINES = 19;
  localparam int unsigned LINES = 6;
  localparam int unsigned REQUESTS = 4000;
  localparam int unsigned DRAIN_LIMIT = 3000;
  // The environment ends every wait within a few dozen cycles, so a request that waits
  // far longer slept through its wake-up (seen at up to 190 cycles over 30 seeds).
  localparam int unsigned WAIT_LIMIT = 400;

  `include "hold_dut.svh"

  int unsigned                   errors;
  int unsigned                   cycle;
  int unsigned                   seed;
  int unsigned                   sent;
  int unsigned                   gone;
  int unsigned                   failed;
  int unsigned                   seq_of_tag   [int unsigned];  // request number by id and tag
  int unsigned                   line_of_seq  [int unsigned];
  logic                          fence_of_seq [int unsigned];
  int unsigned                   last_left    [int unsigned];  // newest request of a line that left
  int unsigned                   sent_at      [int unsigned];
  int unsigned                   longest;
  int unsigned                   fullest;
  logic        [      BUF_W-1:0] busy_count   [BUF_ENTRIES];
  logic                          quiesce;
  // A wake-up can come one cycle before the state it announces, as at a buffer that
  // pulses it in the cycle of the change.
  logic        [BUF_ENTRIES-1:0] pending;
  buf_tag_t                      pending_tag  [BUF_ENTRIES];

  function automatic int unsigned key(input logic [REQ_ID_W-1:0] id,
                                      input logic [TXN_TAG_W-1:0] tag);
    return {id, tag};
  endfunction

  `include "check.svh"

  // a request left I2 on one of its outputs
  task automatic left_i2(input logic [REQ_ID_W-1:0] id, input logic [TXN_TAG_W-1:0] tag,
                         input string how);
    int unsigned k;
    int unsigned seq;
    k = key(id, tag);
    check(seq_of_tag.exists(k), $sformatf("%s of id %0d tag %0d, which is not waiting", how, id, tag
          ));
    if (seq_of_tag.exists(k)) begin
      seq = seq_of_tag[k];
      seq_of_tag.delete(k);
      gone++;
      if (cycle - sent_at[seq] > longest) begin
        longest = cycle - sent_at[seq];
      end
      if (!fence_of_seq[seq]) begin
        if (last_left.exists(line_of_seq[seq])) begin
          check(last_left[line_of_seq[seq]] < seq, $sformatf(
                "request %0d of line %0d left after request %0d of its line",
                seq,
                line_of_seq[seq],
                last_left[line_of_seq[seq]]
                ));
        end
        last_left[line_of_seq[seq]] = seq;
      end
    end
  endtask

  function automatic int find_entry(input chunk_t chunk);
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      if (buf_tags[e].valid && buf_tags[e].chunk == chunk) begin
        return e;
      end
    end
    return -1;
  endfunction

  // BUFFER AND FAR ENGINE MODEL
  // State changes that can end a wait come with their wake-up, as the buffer and the far
  // engine give them.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if ($countones(u_dut.valid_r) > fullest) begin
      fullest = $countones(u_dut.valid_r);
    end
    buf_wake <= '0;
    buf_fail <= '0;
    far_wake <= '0;
    if (rst_n) begin
      if (pass_valid && pass_ready) begin
        left_i2(pass.id, pass.tag, "pass");
      end
      if (local_valid && local_ready) begin
        left_i2(local_op.req.id, local_op.req.tag, "local");
        busy_count[local_op.entry] = busy_count[local_op.entry] + 1'b1;
        buf_tags[local_op.entry].busy <= 1'b1;
      end
      if (far_valid && far_ready) begin
        int s;
        left_i2(far_req.req.id, far_req.req.tag, "far");
        s = -1;
        for (int i = 0; i < FAR_SLOTS; i++) begin
          if (far_tags[i].valid && far_tags[i].chunk == far_req.req.chunk) begin
            s = i;
          end
        end
        if (s < 0) begin
          for (int i = FAR_SLOTS - 1; i >= 0; i--) begin
            if (!far_tags[i].valid) begin
              s = i;
            end
          end
          far_tags[s].valid <= 1'b1;
          far_tags[s].chunk <= far_req.req.chunk;
        end
        if (far_req.buf_hit) begin
          buf_tags[far_req.buf_entry] <= '0;
          buf_wake[far_req.buf_entry] <= 1'b1;
        end
      end
      if (rsp_valid && rsp_ready) begin
        left_i2(rsp.id, rsp.tag, "error answer");
        failed++;
      end
      if (alloc_valid) begin
        check(find_entry(alloc_chunk) < 0, "allocation of a chunk already in the buffer");
        buf_tags[alloc_entry]          <= '0;
        buf_tags[alloc_entry].valid    <= 1'b1;
        buf_tags[alloc_entry].chunk    <= alloc_chunk;
        buf_tags[alloc_entry].fetching <= 1'b1;
      end
      if (clean_valid && buf_tags[clean_entry].dirty) begin
        buf_tags[clean_entry].dirty   <= 1'b0;
        buf_tags[clean_entry].writing <= 1'b1;
      end
      if (free_valid) begin
        check(
            !buf_tags[free_entry].dirty && !buf_tags[free_entry].busy &&
              !buf_tags[free_entry].fetching && !buf_tags[free_entry].writing,
            "free of an entry in use");
        buf_tags[free_entry] <= '0;
        buf_wake[free_entry] <= 1'b1;
      end

      // random progress of the buffer
      for (int e = 0; e < BUF_ENTRIES; e++) begin
        if (pending[e]) begin
          buf_tags[e].fetching <= pending_tag[e].fetching;
          buf_tags[e].busy     <= pending_tag[e].busy;
          buf_tags[e].dirty    <= pending_tag[e].dirty;
          buf_tags[e].writing  <= pending_tag[e].writing;
          pending[e] = 1'b0;
        end else if (buf_tags[e].valid && !(alloc_valid && alloc_entry == BUF_W'(e)) &&
            !(local_valid && local_ready && local_op.entry == BUF_W'(e)) &&
            !(free_valid && free_entry == BUF_W'(e)) &&
            !(far_valid && far_ready && far_req.buf_hit && far_req.buf_entry == BUF_W'(e))) begin
          if (buf_tags[e].fetching && ($urandom % 8 == 0 || quiesce)) begin
            if ($urandom % 10 == 0) begin
              buf_tags[e] <= '0;
              buf_fail[e] <= 1'b1;
            end else if ($urandom % 2 == 0) begin
              buf_tags[e].fetching <= 1'b0;
            end else begin
              pending[e]              = 1'b1;
              pending_tag[e]          = buf_tags[e];
              pending_tag[e].fetching = 1'b0;
            end
            buf_wake[e] <= 1'b1;
          end else if (buf_tags[e].busy && ($urandom % 3 == 0 || quiesce)) begin
            busy_count[e] = 0;
            if ($urandom % 2 == 0) begin
              buf_tags[e].busy  <= 1'b0;
              buf_tags[e].dirty <= 1'b1;
            end else begin
              pending[e]           = 1'b1;
              pending_tag[e]       = buf_tags[e];
              pending_tag[e].busy  = 1'b0;
              pending_tag[e].dirty = 1'b1;
            end
            buf_wake[e] <= 1'b1;
          end else if (buf_tags[e].writing && ($urandom % 6 == 0 || quiesce)) begin
            if ($urandom % 2 == 0) begin
              buf_tags[e].writing <= 1'b0;
            end else begin
              pending[e]             = 1'b1;
              pending_tag[e]         = buf_tags[e];
              pending_tag[e].writing = 1'b0;
            end
            buf_wake[e] <= 1'b1;
          end else if (buf_tags[e].dirty && !buf_tags[e].busy && ($urandom % 40 == 0 || quiesce)) begin
            buf_tags[e].dirty   <= 1'b0;
            buf_tags[e].writing <= 1'b1;
          end else if (!buf_tags[e].busy && !buf_tags[e].dirty && !buf_tags[e].writing &&
                       !buf_tags[e].fetching && !quiesce && $urandom % 1000 == 0) begin
            buf_tags[e] <= '0;
            buf_wake[e] <= 1'b1;
          end
        end
      end

      // random progress of the far engine
      for (int s = 0; s < FAR_SLOTS; s++) begin
        if (far_tags[s].valid && !(far_valid && far_ready && far_req.req.chunk == far_tags[s].chunk) &&
            ($urandom % 12 == 0 || quiesce)) begin
          far_tags[s] <= '0;
          far_wake[s] <= 1'b1;
        end
      end

      bucket_block <= quiesce ? '0 : ($urandom % 4 == 0 ? BUCKETS'(1) << ($urandom % BUCKETS) : '0);
      alloc_ok <= !quiesce ? ($urandom % 3 != 0) : 1'b1;
      pass_ready <= quiesce || $urandom % 5 != 0;
      local_ready <= quiesce || $urandom % 5 != 0;
      far_ready <= quiesce || $urandom % 5 != 0;
      rsp_ready <= quiesce || $urandom % 3 != 0;
    end
  end

  // next allocation: the lowest free entry
  always_comb begin
    alloc_entry = '0;
    for (int e = BUF_ENTRIES - 1; e >= 0; e--) begin
      if (!buf_tags[e].valid) begin
        alloc_entry = BUF_W'(e);
      end
    end
  end

  // REQUEST STAGE
  initial begin
    amo_req_t r;
    int unsigned choice;
    int unsigned line;
    int unsigned waited;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);
    errors       = 0;
    cycle        = 0;
    sent         = 0;
    gone         = 0;
    failed       = 0;
    longest      = 0;
    fullest      = 0;
    quiesce      = 1'b0;
    rst_n        = 1'b0;
    dec_valid    = 1'b0;
    dec          = '0;
    buf_tags     = '0;
    far_tags     = '0;
    pending      = '0;
    buf_wake     = '0;
    buf_fail     = '0;
    far_wake     = '0;
    bucket_block = '0;
    alloc_ok     = 1'b0;
    pass_ready   = 1'b1;
    local_ready  = 1'b1;
    far_ready    = 1'b1;
    rsp_ready    = 1'b1;
    for (int e = 0; e < BUF_ENTRIES; e++) begin
      busy_count[e] = '0;
    end
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    while (sent < REQUESTS) begin
      if ($urandom % 4 != 0) begin
        r        = '0;
        line     = $urandom % LINES;
        r.chunk  = {LINE_W'(line * 977 + 3), 1'($urandom)};
        r.mask   = '1;
        r.id     = 6'($urandom % 48);
        r.tag    = 8'(sent);
        r.policy = bzm_pkg::POLICY_WB;
        choice   = $urandom % 10;
        if (choice < 3) begin
          r.op  = req_op_e'($urandom % 2 == 0 ? REQ_READ : ($urandom % 4 == 0 ? REQ_DROP : REQ_WRITE));
          r.cls = CLASS_PASS;
        end else if (choice < 7) begin
          r.op  = $urandom % 2 == 0 ? REQ_ATOMIC : REQ_REDUCE;
          r.cls = CLASS_LOCAL;
        end else if (choice < 9) begin
          r.op  = REQ_ATOMIC;
          r.cls = CLASS_FAR;
        end else begin
          r.op  = $urandom % 2 == 0 ? REQ_ACQUIRE : REQ_RELEASE;
          r.cls = CLASS_PASS;
        end
        seq_of_tag[key(r.id, r.tag)] = sent;
        line_of_seq[sent] = line;
        sent_at[sent] = cycle;
        fence_of_seq[sent] = r.cls == CLASS_PASS && (r.op == REQ_ACQUIRE || r.op == REQ_RELEASE);
        sent++;
        dec_valid = 1'b1;
        dec       = r;
        waited    = 0;
        #1;
        while (!dec_ready) begin
          @(posedge clk);
          #1;
          waited++;
          check(waited < 2000, "stage head waited 2000 cycles");
          if (waited >= 2000) begin
            break;
          end
        end
        @(posedge clk);
        #1;
        dec_valid = 1'b0;
      end else begin
        @(posedge clk);
        #1;
      end
    end

    quiesce = 1'b1;
    waited  = 0;
    while (gone < sent && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check(gone == sent, $sformatf("%0d of %0d requests left I2 after the drain", gone, sent));
    check(!evt_hold, "hold queue not empty after the drain");
    check(longest <= WAIT_LIMIT, $sformatf("a request waited %0d cycles in the hold stage", longest
          ));

    if (errors == 0) begin
      $display(
          "PASS bzm_amo_hold random: %0d requests, %0d fetch failures, %0d cycles, longest wait %0d, %0d held at most",
          sent, failed, cycle, longest, fullest);
    end else begin
      $display("FAIL bzm_amo_hold random: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
