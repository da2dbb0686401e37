// Request stage, hold stage and slice side together: pass-through timing, rate and release parts.
module tb;
  import bzm_amo_pkg::*;

  localparam int unsigned FAIL_LINES = 19;
  localparam int unsigned OWN = 63;
  localparam int unsigned RATE_CYCLES = 2000;
  localparam logic [ADDR_W-1:0] UC_BASE = 48'h0000_0040_0000;

  `include "down_dut.svh"

  // UPSTREAM
  logic req_valid;
  logic req_ready;
  logic [2:0] req_op;
  logic [1:0] req_scope;
  logic [ADDR_W-1:0] req_addr;
  logic [2:0] req_amo_type;
  logic [1:0] req_sem;
  logic [REQ_ID_W-1:0] req_id;
  logic [TXN_TAG_W-1:0] req_tag;

  // BETWEEN THE UNITS
  bzm_pkg::region_t [bzm_pkg::REGIONS-1:0] regions;
  logic dec_valid;
  logic dec_ready;
  amo_req_t dec;
  logic [REQUESTERS-1:0] held_ids;
  logic far_valid;
  far_req_t far_req;

  // STAND-INS FOR THE BUFFER, ALU AND FAR ENGINE
  buf_tag_t [BUF_ENTRIES-1:0] no_tags;
  far_tag_t [FAR_SLOTS-1:0] no_slots;
  int unsigned far_taken;
  logic [TXN_TAG_W-1:0] far_tag;

  int unsigned errors;
  int unsigned cycle;
  int unsigned accepted_at[int unsigned];
  int unsigned accepted;
  int unsigned worst_in;
  int unsigned worst_out;
  logic [TXN_TAG_W-1:0] echo_tag[$];
  logic [REQ_ID_W-1:0] echo_id[$];
  logic [2:0] echo_op[$];
  int unsigned echo_at[$];
  logic [TXN_TAG_W-1:0] echo_orig[$];  // the requester's tag
  logic answered_r;
  logic inject;  // the test answers a release
  logic [REQ_ID_W-1:0] inject_id;
  logic [TXN_TAG_W-1:0] inject_tag;
  logic [TXN_TAG_W-1:0] answered_tag_r;
  logic [REQ_ID_W-1:0] answered_id_r;
  logic echo;
  int unsigned releases_seen;
  logic [REQ_ID_W-1:0] release_id;
  logic [TXN_TAG_W-1:0] release_tag;
  int unsigned release_at;

  assign no_tags  = '0;
  assign no_slots = '0;

  // SLICE SIDE STAND-INS
  // Only passed requests reach the slice side here, and the slice takes and answers at once.
  assign alu_rsp_valid = 1'b0;
  assign alu_rsp       = '0;
  assign far_rsp_valid = 1'b0;
  assign far_rsp       = '0;
  assign fetch_valid   = 1'b0;
  assign fetch         = '0;
  assign fill_ready    = 1'b1;
  assign write_valid   = 1'b0;
  assign write         = '0;
  assign drop_valid    = 1'b0;
  assign drop          = '0;
  assign dn_req_ready  = 1'b1;
  assign dn_rsp_data   = '0;
  assign dn_rsp_error  = 1'b0;
  assign rsp_ready     = 1'b1;

  bzm_amo_in #(
      .AMO_OWN_ID(OWN)
  ) u_in (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_req_valid       (req_valid),
      .o_req_ready       (req_ready),
      .i_req_op          (req_op),
      .i_req_scope       (req_scope),
      .i_req_addr        (req_addr),
      .i_req_mask        ('1),
      .i_req_data        ('0),
      .i_req_cmp         ('0),
      .i_req_amo_op      (4'(AMO_ADD)),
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
      .o_flush_valid     (),
      .i_flush_ready     (1'b1),
      .i_flush_done      (1'b0),
      .i_held_ids        (held_ids),
      .i_far_busy_ids    ('0),
      .i_rel_room        (rel_room),
      .o_evt_refused     (),
      .o_evt_reduce      (),
      .o_evt_rel_error   ()
  );

  bzm_amo_hold u_hold (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_dec_valid   (dec_valid),
      .o_dec_ready   (dec_ready),
      .i_dec         (dec),
      .i_buf_tags    (no_tags),
      .i_buf_wake    ('0),
      .i_buf_fail    ('0),
      .o_alloc_valid (),
      .o_alloc_chunk (),
      .o_alloc_wb    (),
      .i_alloc_ok    (1'b0),
      .i_alloc_entry ('0),
      .o_clean_valid (),
      .o_clean_entry (),
      .o_free_valid  (),
      .o_free_entry  (),
      .i_far_tags    (no_slots),
      .i_far_wake    ('0),
      .i_bucket_block(bucket_block),
      .o_pass_valid  (pass_valid),
      .i_pass_ready  (pass_ready),
      .o_pass        (pass),
      .o_local_valid (),
      .i_local_ready (1'b0),
      .o_local       (),
      .o_far_valid   (far_valid),
      .i_far_ready   (1'b1),
      .o_far         (far_req),
      .o_rsp_valid   (hold_rsp_valid),
      .i_rsp_ready   (hold_rsp_ready),
      .o_rsp         (hold_rsp),
      .o_held_ids    (held_ids),
      .o_evt_hold    (),
      .o_evt_buf_hit (),
      .o_evt_buf_miss()
  );

  `include "check.svh"

  // offer one DIE request until the unit takes it, and give the cycle it was taken in
  task automatic offer(input logic [2:0] op, input logic [ADDR_W-1:0] addr, input logic [1:0] sem,
                       input logic [REQ_ID_W-1:0] id, input logic [TXN_TAG_W-1:0] tag,
                       output int unsigned taken_at);
    req_valid = 1'b1;
    req_op    = op;
    req_scope = 2'(bzm_pkg::SCOPE_DIE);
    req_addr  = addr;
    req_sem   = sem;
    req_id    = id;
    req_tag   = tag;
    @(negedge clk);
    while (!req_ready) @(negedge clk);
    taken_at = cycle;
    @(posedge clk);
    #1;
    req_valid = 1'b0;
  endtask

  // answer the release the slice model saw last
  task automatic answer_release();
    inject     = 1'b1;
    inject_id  = release_id;
    inject_tag = release_tag;
    while (!(dn_rsp_valid && !echo && dn_rsp_ready)) @(negedge clk);
    inject = 1'b0;
    @(posedge clk);
    #1;
  endtask

  // SLICE MODEL
  // Every read or write is answered two cycles after the slice takes it, so the
  // unit's own cycles are what the checks measure. Releases are answered by the test.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (req_valid && req_ready) begin
        accepted_at[{req_id, req_tag}] = cycle;
        accepted++;
      end
      if (dn_req_valid) begin
        if (dn_req_op == 3'(REQ_RELEASE)) begin
          releases_seen++;
          release_id  = dn_req_id;
          release_tag = dn_req_tag;
          release_at  = cycle;
        end else begin
          if (accepted_at.exists({dn_req_id, 8'(dn_req_addr[13:6])})) begin
            int unsigned waited;
            waited = cycle - accepted_at[{dn_req_id, 8'(dn_req_addr[13:6])}];
            if (waited > worst_in) begin
              worst_in = waited;
            end
          end
          echo_tag.push_back(dn_req_tag);
          echo_id.push_back(dn_req_id);
          echo_op.push_back(dn_req_op);
          echo_at.push_back(cycle + 2);
          echo_orig.push_back(8'(dn_req_addr[13:6]));
        end
      end
      if (far_valid) begin
        far_taken++;
        far_tag = far_req.req.tag;
      end
    end
  end

  // answers, one a cycle, in order, each held until the unit takes it
  always @(posedge clk) begin
    logic taken;
    taken = dn_rsp_valid && dn_rsp_ready;
    if (!rst_n) begin
      dn_rsp_valid <= 1'b0;
      echo         <= 1'b0;
      answered_r   <= 1'b0;
    end else begin
      answered_r <= taken && echo;
      if (taken && echo) begin
        answered_tag_r <= echo_orig[0];
        answered_id_r  <= echo_id[0];
        void'(echo_tag.pop_front());
        void'(echo_id.pop_front());
        void'(echo_op.pop_front());
        void'(echo_at.pop_front());
        void'(echo_orig.pop_front());
      end
      if (dn_rsp_valid && !taken) begin
        // held
      end else if (inject) begin
        dn_rsp_valid <= 1'b1;
        dn_rsp_op    <= 2'(bzm_pkg::RSP_RELEASE_ACK);
        dn_rsp_id    <= inject_id;
        dn_rsp_tag   <= inject_tag;
        echo         <= 1'b0;
      end else if (echo_at.size() != 0 && echo_at[0] <= cycle + 1) begin
        dn_rsp_valid <= 1'b1;
        dn_rsp_op    <= echo_op[0] == 3'(REQ_WRITE) ? 2'(bzm_pkg::RSP_WRITE_ACK) :
                        2'(bzm_pkg::RSP_READ_DATA);
        dn_rsp_id <= echo_id[0];
        dn_rsp_tag <= echo_tag[0];
        echo <= 1'b1;
      end else begin
        dn_rsp_valid <= 1'b0;
        echo         <= 1'b0;
      end
    end
  end

  // response delay: the answer the slice gives in cycle r is offered upstream in r+1
  always @(posedge clk) begin
    if (rst_n && answered_r) begin
      if (!(rsp_valid && rsp_tag == answered_tag_r && rsp_id == answered_id_r)) begin
        worst_out++;
      end
    end
  end

  initial begin
    int unsigned first;
    int unsigned atomic_at;
    int unsigned rate_accepted;
    errors            = 0;
    cycle             = 0;
    accepted          = 0;
    worst_in          = 0;
    worst_out         = 0;
    far_taken         = 0;
    releases_seen     = 0;
    rst_n             = 1'b0;
    req_valid         = 1'b0;
    req_op            = 3'(REQ_READ);
    req_scope         = 2'd0;
    req_addr          = '0;
    req_amo_type      = 3'(TYPE_U32);
    req_sem           = 2'(SEM_RELAXED);
    req_id            = 6'd1;
    req_tag           = '0;
    regions           = '0;
    regions[0].enable = 1'b1;
    regions[0].policy = bzm_pkg::POLICY_UC;
    regions[0].base   = UC_BASE[ADDR_W-1:12];
    regions[0].limit  = UC_BASE[ADDR_W-1:12] + 'hff;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // PASS-THROUGH RATE AND DELAY
    // Each request's tag is its chunk number, so the slice model finds its acceptance.
    rate_accepted = 0;
    begin
      int unsigned c;
      c = 0;
      for (int k = 0; k < RATE_CYCLES; k++) begin
        req_valid = 1'b1;
        req_op    = (c % 4 == 0) ? 3'(REQ_WRITE) : 3'(REQ_READ);
        req_id    = 6'(c % 32);
        req_tag   = 8'(c % 256);
        req_addr  = {34'(c), 8'(c % 256), 6'd0};
        @(negedge clk);
        if (req_ready) begin
          rate_accepted++;
          c++;
        end
        @(posedge clk);
        #1;
      end
    end
    req_valid = 1'b0;
    repeat (20) @(posedge clk);
    #1;
    check(rate_accepted * 100 >= RATE_CYCLES * 95, $sformatf(
          "%0d requests accepted in %0d cycles", rate_accepted, RATE_CYCLES));
    check(worst_in <= 2, $sformatf(
          "a passed request reached the slice %0d cycles after acceptance", worst_in));
    check(worst_out == 0, $sformatf(
          "%0d slice answers not offered upstream in the next cycle", worst_out));
    $display("pass-through: %0d of %0d cycles accepted, %0d cycles added on the way in",
             rate_accepted, RATE_CYCLES, worst_in);

    // RELEASE PART OF A FAR ATOMIC
    offer(3'(REQ_ATOMIC), UC_BASE, 2'(SEM_RELEASE), 6'd7, 8'hE1, atomic_at);
    first = cycle;
    while (releases_seen == 0 && cycle < first + 20) begin
      @(posedge clk);
      #1;
    end
    check(releases_seen == 1 && release_id == 6'd7, "no release of the atomic's release part");
    check(far_taken == 0, "atomic went far before its release part");
    repeat (3) @(posedge clk);
    #1;
    check(far_taken == 0, "atomic went far before its release was answered");
    answer_release();
    repeat (6) @(posedge clk);
    #1;
    check(far_taken == 1 && far_tag == 8'hE1, "atomic not sent far after its release part");
    check(!rsp_valid, "the release part's answer went upstream");

    // PLAIN DIE RELEASE REACHES THE SLICE PORT IN THE SECOND CYCLE AFTER ACCEPTANCE
    offer(3'(REQ_RELEASE), '0, 2'(SEM_RELAXED), 6'd9, 8'hE2, first);
    while (releases_seen == 1 && cycle < first + 20) begin
      @(posedge clk);
      #1;
    end
    check(releases_seen == 2 && release_id == 6'd9, "plain DIE release never reached the slice");
    check(release_at == first + 2, $sformatf(
          "plain DIE release reached the slice %0d cycles after acceptance", release_at - first));
    answer_release();
    check(rsp_valid && rsp_id == 6'd9 && rsp_tag == 8'hE2, "plain DIE release not answered upstream");

    if (errors == 0) begin
      $display("PASS bzm_amo front after %0d cycles", cycle);
    end else begin
      $display("FAIL bzm_amo front: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #1000000;
    $display("FAIL bzm_amo front: cycle watchdog");
    $fatal(1);
  end

endmodule
