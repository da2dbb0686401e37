// Reset from an unknown start: control outputs known, first ready cycle, a first acquire and AXI traffic.
module x_reset_tb;
  import bzm_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned CYCLE_LIMIT = 3000;
  localparam int unsigned READY_CYCLE = 257;  // counted from 0 in the first cycle after reset
  localparam int unsigned ANSWER_LIMIT = 8;
  localparam int unsigned RESPONSE_LIMIT = 400;
  localparam int unsigned READ_LATENCY = 24;
  localparam int unsigned WRITE_LATENCY = 12;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h425A_4D01;
  localparam logic [APB_ADDR_W-1:0] CTRL_OFFSET = 12'h004;
  localparam logic [APB_DATA_W-1:0] CTRL_WRITE_THROUGH = 32'h0000_0010;
  localparam logic [REQ_ID_W-1:0] ACQUIRE_ID = REQ_ID_W'(37);
  localparam logic [TXN_TAG_W-1:0] ACQUIRE_TAG = TXN_TAG_W'(201);
  localparam int unsigned READS = 4;
  localparam logic [ADDR_W-1:0] READ_BASE = 48'h0000_1234_5000;
  localparam logic [ADDR_W-1:0] READ_STRIDE = 48'h0000_0000_1080;
  localparam logic [ADDR_W-1:0] WRITE_ADDR = 48'h0000_0abc_d140;
  localparam logic [MASK_W-1:0] WRITE_MASK = 64'h00ff_0f0f_f0f0_ff00;
  localparam logic [MASK_W-1:0] FULL_MASK = '1;
  localparam logic [REQ_ID_W-1:0] WRITER_ID = REQ_ID_W'(9);

  typedef struct {
    logic [1:0]            op;
    logic [REQ_ID_W-1:0]   id;
    logic [TXN_TAG_W-1:0]  tag;
    logic [CHUNK_BITS-1:0] data;
    logic                  error;
    int                    cycle;
  } response_t;

  typedef struct {
    logic [AXI_ID_W-1:0]  id;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
    int                   due;
  } burst_t;

  typedef response_t response_queue_t[$];
  typedef logic [7:0] memory_t[logic [ADDR_W-1:0]];

  // PORTS
  logic                             i_clk;
  logic                             i_rst_n;
  logic                             i_req_valid;
  logic                             o_req_ready;
  logic            [           2:0] i_req_op;
  logic            [           1:0] i_req_scope;
  logic            [    ADDR_W-1:0] i_req_addr;
  logic            [    MASK_W-1:0] i_req_mask;
  logic            [CHUNK_BITS-1:0] i_req_data;
  logic            [  REQ_ID_W-1:0] i_req_id;
  logic            [ TXN_TAG_W-1:0] i_req_tag;
  logic                             o_rsp_valid;
  logic                             i_rsp_ready;
  logic            [           1:0] o_rsp_op;
  logic            [  REQ_ID_W-1:0] o_rsp_id;
  logic            [ TXN_TAG_W-1:0] o_rsp_tag;
  logic            [CHUNK_BITS-1:0] o_rsp_data;
  logic                             o_rsp_error;
  logic                             i_psel;
  logic                             i_penable;
  logic                             i_pwrite;
  logic            [APB_ADDR_W-1:0] i_paddr;
  logic            [APB_DATA_W-1:0] i_pwdata;
  logic            [APB_DATA_W-1:0] o_prdata;
  logic                             o_pready;
  logic                             o_pslverr;
  logic                             o_irq;
  logic                             o_awvalid;
  logic                             i_awready;
  logic            [  AXI_ID_W-1:0] o_awid;
  logic            [    ADDR_W-1:0] o_awaddr;
  logic            [ AXI_LEN_W-1:0] o_awlen;
  logic            [           2:0] o_awsize;
  logic            [           1:0] o_awburst;
  logic            [           3:0] o_awcache;
  logic            [           2:0] o_awprot;
  logic            [AXI_USER_W-1:0] o_awuser;
  logic                             o_wvalid;
  logic                             i_wready;
  logic            [AXI_DATA_W-1:0] o_wdata;
  logic            [AXI_STRB_W-1:0] o_wstrb;
  logic                             o_wlast;
  logic                             i_bvalid;
  logic                             o_bready;
  logic            [  AXI_ID_W-1:0] i_bid;
  logic            [           1:0] i_bresp;
  logic                             o_arvalid;
  logic                             i_arready;
  logic            [  AXI_ID_W-1:0] o_arid;
  logic            [    ADDR_W-1:0] o_araddr;
  logic            [ AXI_LEN_W-1:0] o_arlen;
  logic            [           2:0] o_arsize;
  logic            [           1:0] o_arburst;
  logic            [           3:0] o_arcache;
  logic            [           2:0] o_arprot;
  logic            [AXI_USER_W-1:0] o_aruser;
  logic                             i_rvalid;
  logic                             o_rready;
  logic            [  AXI_ID_W-1:0] i_rid;
  logic            [AXI_DATA_W-1:0] i_rdata;
  logic            [           1:0] i_rresp;
  logic                             i_rlast;

  // CHECK STATE
  int                               errors;
  int                               cycle;  // cycles since reset ended, -1 in reset
  int                               first_ready;
  logic            [          10:0] control;
  int                               read_bursts;
  int                               write_bursts;
  int                               strobed_bytes;
  int                               b_cycle;

  // RESPONSES AND MEMORY
  response_queue_t                  responses;
  memory_t                          written;

  bzm_top u_top (.*);

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = !i_clk;
  end

  assign control = {
    o_req_ready, o_rsp_valid, o_pready, o_pslverr, o_irq, o_awvalid, o_wvalid, o_wlast, o_bready, o_arvalid, o_rready
  };

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("x_reset_tb: cycle %0d, %s", cycle, message);
  endtask

  // MEMORY BEHIND THE AXI PORT
  // Bytes never written read as a mix of their address bits.
  function automatic logic [7:0] memory_byte(input logic [ADDR_W-1:0] addr);
    if (written.exists(addr)) return written[addr];
    return 8'(addr ^ (addr >> 8) ^ (addr >> 16) ^ (addr >> 24)) ^ 8'ha5;
  endfunction

  function automatic logic [CHUNK_BITS-1:0] memory_chunk(input logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] base = {addr[ADDR_W-1:6], 6'd0};
    for (int i = 0; i < MASK_W; i++) memory_chunk[8*i+:8] = memory_byte(base + ADDR_W'(i));
  endfunction

  // Odd reads take the upper half of their line.
  function automatic logic [ADDR_W-1:0] read_address(input int r);
    return READ_BASE + ADDR_W'(r) * READ_STRIDE + (r % 2 == 1 ? ADDR_W'(64) : ADDR_W'(0));
  endfunction

  function automatic logic [CHUNK_BITS-1:0] write_pattern();
    for (int i = 0; i < MASK_W; i++) write_pattern[8*i+:8] = 8'(8'h3c + 7 * i);
  endfunction

  // CYCLE MONITOR
  // Outputs are sampled at the falling edge, half a cycle away from the registers, and
  // inputs change just after the rising edge.
  initial begin
    errors      = 0;
    cycle       = -1;
    first_ready = -1;
    @(posedge i_rst_n);
    cycle = 0;
    forever begin
      if ($isunknown(control)) fail($sformatf("control outputs unknown: %b", control));
      if (o_req_ready === 1'b1 && first_ready < 0) first_ready = cycle;
      if (o_rsp_valid === 1'b1 && i_rsp_ready) begin
        responses.push_back('{o_rsp_op, o_rsp_id, o_rsp_tag, o_rsp_data, o_rsp_error, cycle});
      end
      if (cycle >= CYCLE_LIMIT) begin
        fail("cycle limit reached");
        $error("x_reset_tb: FAIL, %0d errors", errors);
        $finish;
      end
      @(negedge i_clk);
    end
  end

  // The cycle number moves at the rising edge, so every process reads one value
  // between two edges.
  initial begin
    @(posedge i_rst_n);
    forever begin
      @(posedge i_clk);
      cycle++;
    end
  end

  // AXI SLAVE
  // Read bursts are answered after READ_LATENCY cycles, the youngest due burst first,
  // so that ids return out of order. A write is answered WRITE_LATENCY cycles after
  // its last beat.
  initial begin
    burst_t                  reads_waiting [$];
    burst_t                  writes_waiting[$];
    burst_t                  b_waiting     [$];
    burst_t                  r_burst;
    burst_t                  burst;
    logic   [    ADDR_W-1:0] sector;
    logic   [    ADDR_W-1:0] byte_addr;
    logic   [CHUNK_BITS-1:0] pattern;
    int                      offset;
    int                      pick;
    int                      r_beat;
    int                      w_beat;
    logic                    r_active;
    logic ar_fire, r_fire, aw_fire, w_fire, b_fire;

    pattern       = write_pattern();
    read_bursts   = 0;
    write_bursts  = 0;
    strobed_bytes = 0;
    b_cycle       = -1;
    r_active      = 1'b0;
    r_beat        = 0;
    w_beat        = 0;
    i_awready     = 1'b1;
    i_wready      = 1'b1;
    i_arready     = 1'b1;
    i_bvalid      = 1'b0;
    i_bid         = '0;
    i_bresp       = '0;
    i_rvalid      = 1'b0;
    i_rid         = '0;
    i_rdata       = '0;
    i_rresp       = '0;
    i_rlast       = 1'b0;

    forever begin
      @(negedge i_clk);
      ar_fire = o_arvalid === 1'b1 && i_arready;
      aw_fire = o_awvalid === 1'b1 && i_awready;
      w_fire  = o_wvalid === 1'b1 && i_wready;
      r_fire  = i_rvalid && o_rready === 1'b1;
      b_fire  = i_bvalid && o_bready === 1'b1;
      if (b_fire) b_cycle = cycle;

      if (ar_fire) begin
        read_bursts++;
        if ($isunknown({o_arid, o_araddr, o_arlen, o_arsize, o_arburst, o_arcache, o_arprot, o_aruser})) begin
          fail("AR payload unknown");
        end else begin
          if (o_arsize !== 3'd5 || o_arburst !== 2'd1 || o_arcache !== 4'b0010 || o_arprot !== 3'b010 ||
              o_aruser !== AXI_USER_W'(SCOPE_DIE) || o_araddr[4:0] !== 5'd0 ||
              32'(o_araddr[6:5]) + 32'(o_arlen) > 3)
            fail($sformatf(
                 "AR burst addr %h len %0d size %0d burst %0d cache %b prot %b user %0d",
                 o_araddr,
                 o_arlen,
                 o_arsize,
                 o_arburst,
                 o_arcache,
                 o_arprot,
                 o_aruser
                 ));
          foreach (reads_waiting[i]) begin
            if (reads_waiting[i].id == o_arid) fail($sformatf("AR id %0d reused while in flight", o_arid));
          end
          reads_waiting.push_back('{o_arid, o_araddr, o_arlen, cycle + READ_LATENCY});
        end
      end

      if (aw_fire) begin
        write_bursts++;
        if ($isunknown({o_awid, o_awaddr, o_awlen, o_awsize, o_awburst, o_awcache, o_awprot, o_awuser})) begin
          fail("AW payload unknown");
        end else begin
          if (o_awsize !== 3'd5 || o_awburst !== 2'd1 || o_awcache !== 4'b0010 || o_awprot !== 3'b010 ||
              o_awuser !== AXI_USER_W'(SCOPE_DIE) || o_awaddr[4:0] !== 5'd0 ||
              32'(o_awaddr[6:5]) + 32'(o_awlen) > 3)
            fail($sformatf(
                 "AW burst addr %h len %0d size %0d burst %0d cache %b prot %b user %0d",
                 o_awaddr,
                 o_awlen,
                 o_awsize,
                 o_awburst,
                 o_awcache,
                 o_awprot,
                 o_awuser
                 ));
          writes_waiting.push_back('{o_awid, o_awaddr, o_awlen, 0});
        end
      end

      // W beats follow the AW order. Every strobed byte must be a byte of the write.
      if (w_fire) begin
        if (writes_waiting.size() == 0) begin
          fail("W beat without a write burst");
        end else if ($isunknown({o_wstrb, o_wlast})) begin
          fail("W strobes unknown");
        end else begin
          sector = writes_waiting[0].addr + ADDR_W'(SECTOR_BYTES * w_beat);
          for (int i = 0; i < AXI_STRB_W; i++) begin
            if (o_wstrb[i]) begin
              byte_addr = sector + ADDR_W'(i);
              offset    = int'(byte_addr - WRITE_ADDR);
              strobed_bytes++;
              if (offset < 0 || offset >= MASK_W || !WRITE_MASK[offset])
                fail($sformatf("W strobes byte %h outside the write", byte_addr));
              else if (o_wdata[8*i+:8] !== pattern[8*offset+:8])
                fail($sformatf("W byte %h is %h", byte_addr, o_wdata[8*i+:8]));
              written[byte_addr] = o_wdata[8*i+:8];
            end
          end
          if (o_wlast !== (w_beat == int'(writes_waiting[0].len))) fail("WLAST out of place");
          if (w_beat == int'(writes_waiting[0].len)) begin
            burst = writes_waiting.pop_front();
            burst.due = cycle + WRITE_LATENCY;
            b_waiting.push_back(burst);
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end

      // inputs of the next cycle
      @(posedge i_clk);
      #1;
      if (b_fire) i_bvalid = 1'b0;
      if (!i_bvalid && b_waiting.size() != 0 && b_waiting[0].due <= cycle) begin
        burst    = b_waiting.pop_front();
        i_bvalid = 1'b1;
        i_bid    = burst.id;
        i_bresp  = 2'b00;
      end

      if (r_fire) begin
        if (r_beat == int'(r_burst.len)) begin
          r_active = 1'b0;
          i_rvalid = 1'b0;
        end else begin
          r_beat++;
        end
      end
      if (!r_active) begin
        pick = -1;
        foreach (reads_waiting[i]) if (reads_waiting[i].due <= cycle) pick = i;
        if (pick >= 0) begin
          r_burst = reads_waiting[pick];
          reads_waiting.delete(pick);
          r_active = 1'b1;
          r_beat   = 0;
        end
      end
      if (r_active) begin
        sector   = r_burst.addr + ADDR_W'(SECTOR_BYTES * r_beat);
        i_rvalid = 1'b1;
        i_rid    = r_burst.id;
        i_rresp  = 2'b00;
        i_rlast  = r_beat == int'(r_burst.len);
        for (int i = 0; i < AXI_STRB_W; i++) i_rdata[8*i+:8] = memory_byte(sector + ADDR_W'(i));
      end
    end
  end

  // REQUEST AND APB STEPS
  // Each step starts at an input change point and ends at one.
  task automatic request(input logic [2:0] op, input logic [1:0] scope, input logic [ADDR_W-1:0] addr,
                         input logic [MASK_W-1:0] mask, input logic [CHUNK_BITS-1:0] data,
                         input logic [REQ_ID_W-1:0] id, input logic [TXN_TAG_W-1:0] tag, output int accepted);
    i_req_valid = 1'b1;
    i_req_op    = op;
    i_req_scope = scope;
    i_req_addr  = addr;
    i_req_mask  = mask;
    i_req_data  = data;
    i_req_id    = id;
    i_req_tag   = tag;
    do @(negedge i_clk); while (o_req_ready !== 1'b1);
    accepted = cycle;
    @(posedge i_clk);
    #1;
    i_req_valid = 1'b0;
  endtask

  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                     output logic [APB_DATA_W-1:0] rdata, output logic slverr, output int done);
    i_psel    = 1'b1;
    i_penable = 1'b0;
    i_pwrite  = write;
    i_paddr   = addr;
    i_pwdata  = wdata;
    @(posedge i_clk);
    #1;
    i_penable = 1'b1;
    do @(negedge i_clk); while (o_pready !== 1'b1);
    rdata  = o_prdata;
    slverr = o_pslverr;
    done   = cycle;
    @(posedge i_clk);
    #1;
    i_psel    = 1'b0;
    i_penable = 1'b0;
  endtask

  task automatic await_response(input logic [TXN_TAG_W-1:0] tag, output response_t found);
    int start = cycle;
    forever begin
      foreach (responses[i]) begin
        if (responses[i].tag == tag) begin
          found = responses[i];
          responses.delete(i);
          return;
        end
      end
      if (cycle - start > RESPONSE_LIMIT) begin
        fail($sformatf("no response with tag %0d", tag));
        found = '{2'd0, '0, tag, 'x, 1'bx, -1};
        return;
      end
      @(posedge i_clk);
      #1;
    end
  endtask

  task automatic check_read(input response_t found, input logic [REQ_ID_W-1:0] id, input logic [ADDR_W-1:0] addr);
    logic [CHUNK_BITS-1:0] expected = memory_chunk(addr);
    if (found.cycle < 0) return;
    if (found.op !== RSP_READ_DATA || found.id !== id || found.error !== 1'b0)
      fail($sformatf("read of %h answered with op %0d id %0d error %b", addr, found.op, found.id, found.error));
    else if (found.data !== expected)
      fail($sformatf("read of %h returned %h, expected %h", addr, found.data, expected));
  endtask

  // STIMULUS
  initial begin
    response_t                  found;
    logic      [APB_DATA_W-1:0] rdata;
    logic                       slverr;
    int                         accepted;
    int                         apb_done;
    int                         hit_bursts;

    i_rst_n     = 1'b0;
    i_req_valid = 1'b0;
    i_req_op    = '0;
    i_req_scope = '0;
    i_req_addr  = '0;
    i_req_mask  = '0;
    i_req_data  = '0;
    i_req_id    = '0;
    i_req_tag   = '0;
    i_rsp_ready = 1'b1;
    i_psel      = 1'b0;
    i_penable   = 1'b0;
    i_pwrite    = 1'b0;
    i_paddr     = '0;
    i_pwdata    = '0;

    // reset
    repeat (RESET_CYCLES) begin
      @(negedge i_clk);
      if ($isunknown(control)) begin
        fail($sformatf("control outputs %b unknown in reset", control));
      end else if (o_req_ready || o_rsp_valid || o_awvalid || o_wvalid || o_arvalid) begin
        fail($sformatf("ready or valid high in reset (%b)", control));
      end
    end

    // Cycle 0 follows the last edge in reset. An acquire is offered from it on, and
    // ID is read with the setup phase in cycle 0.
    i_rst_n = 1'b1;
    fork
      begin
        request(OP_ACQUIRE, 2'(SCOPE_DEVICE), '0, '0, '0, ACQUIRE_ID, ACQUIRE_TAG, accepted);
      end
      begin
        apb(1'b0, '0, '0, rdata, slverr, apb_done);
        if (apb_done != 1 || rdata !== ID_VALUE || slverr !== 1'b0)
          fail($sformatf("ID reads %h, PSLVERR %b, ready in cycle %0d", rdata, slverr, apb_done));
      end
    join
    await_response(ACQUIRE_TAG, found);
    if (first_ready != READY_CYCLE)
      fail($sformatf("o_req_ready first high in cycle %0d after reset, expected %0d", first_ready, READY_CYCLE));
    if (accepted != first_ready) fail($sformatf("the first acquire was accepted in cycle %0d", accepted));
    if (found.op !== RSP_ACQUIRE_ACK || found.id !== ACQUIRE_ID || found.error !== 1'b0 ||
        found.cycle - accepted > ANSWER_LIMIT)
      fail($sformatf(
           "the acquire accepted in cycle %0d was answered in cycle %0d, op %0d error %b",
           accepted,
           found.cycle,
           found.op,
           found.error
           ));
    $display("x_reset_tb: ready from cycle %0d, acquire answered %0d cycles after acceptance", first_ready,
             found.cycle - accepted);

    // READ MISSES
    // Writes go downstream from here on. The reads miss in four lines and their
    // fills return out of order.
    apb(1'b1, CTRL_OFFSET, CTRL_WRITE_THROUGH, rdata, slverr, apb_done);
    if (slverr !== 1'b0) fail("CTRL write failed");
    for (int r = 0; r < READS; r++) begin
      request(OP_READ, 2'(SCOPE_DIE), read_address(r), FULL_MASK, '0, REQ_ID_W'(r + 1), TXN_TAG_W'(r + 10), accepted);
    end
    for (int r = 0; r < READS; r++) begin
      await_response(TXN_TAG_W'(r + 10), found);
      check_read(found, REQ_ID_W'(r + 1), read_address(r));
    end
    if (read_bursts < READS) fail($sformatf("%0d read bursts for %0d read misses", read_bursts, READS));

    // WRITE-THROUGH WRITE AND RELEASE
    // The write is answered from the write buffer, and the release once its B is taken.
    request(OP_WRITE, 2'(SCOPE_DIE), WRITE_ADDR, WRITE_MASK, write_pattern(), WRITER_ID, TXN_TAG_W'(30), accepted);
    await_response(TXN_TAG_W'(30), found);
    if (found.op !== RSP_WRITE_ACK || found.id !== WRITER_ID || found.error !== 1'b0)
      fail($sformatf("write answered with op %0d id %0d error %b", found.op, found.id, found.error));
    request(OP_RELEASE, 2'(SCOPE_DIE), '0, '0, '0, WRITER_ID, TXN_TAG_W'(31), accepted);
    await_response(TXN_TAG_W'(31), found);
    if (found.op !== RSP_RELEASE_ACK || found.id !== WRITER_ID || found.error !== 1'b0)
      fail($sformatf("release answered with op %0d id %0d error %b", found.op, found.id, found.error));
    if (write_bursts == 0 || strobed_bytes != $countones(WRITE_MASK) || b_cycle < 0 || found.cycle <= b_cycle)
      fail($sformatf(
           "release answered in cycle %0d, last B in cycle %0d, %0d write bursts strobed %0d bytes",
           found.cycle,
           b_cycle,
           write_bursts,
           strobed_bytes
           ));

    // READ BACK
    // The written chunk is fetched again and holds the written bytes. The first read
    // line is valid, so its second read is a hit with no burst.
    request(OP_READ, 2'(SCOPE_DIE), WRITE_ADDR, FULL_MASK, '0, REQ_ID_W'(5), TXN_TAG_W'(40), accepted);
    await_response(TXN_TAG_W'(40), found);
    check_read(found, REQ_ID_W'(5), WRITE_ADDR);
    hit_bursts = read_bursts;
    request(OP_READ, 2'(SCOPE_DIE), READ_BASE, FULL_MASK, '0, REQ_ID_W'(6), TXN_TAG_W'(41), accepted);
    await_response(TXN_TAG_W'(41), found);
    check_read(found, REQ_ID_W'(6), READ_BASE);
    if (read_bursts != hit_bursts) fail("the read of a valid line at DIE scope issued a read burst");

    repeat (20) @(negedge i_clk);
    if (responses.size() != 0) fail($sformatf("%0d responses not expected", responses.size()));

    // RESULTS
    $display("x_reset_tb: %0d cycles checked, %0d read and %0d write bursts, %0d strobed bytes", cycle, read_bursts,
             write_bursts, strobed_bytes);
    if (errors != 0) begin
      $error("x_reset_tb: FAIL, %0d errors", errors);
    end else begin
      $display("x_reset_tb: PASS");
    end
    $finish;
  end

endmodule
