// Reset from an unknown start: control outputs known, first ready cycle and a first acquire.
module x_reset_tb;
  import bzm_pkg::*;

  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned RUN_CYCLES = 400;
  localparam int unsigned READY_CYCLE = 257;  // counted from 0 in the first cycle after reset
  localparam int unsigned ANSWER_LIMIT = 8;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h425A_4D01;
  localparam logic [REQ_ID_W-1:0] ACQUIRE_ID = REQ_ID_W'(37);
  localparam logic [TXN_TAG_W-1:0] ACQUIRE_TAG = TXN_TAG_W'(201);

  // PORTS
  logic                  i_clk;
  logic                  i_rst_n;
  logic                  i_req_valid;
  logic                  o_req_ready;
  logic [           2:0] i_req_op;
  logic [           1:0] i_req_scope;
  logic [    ADDR_W-1:0] i_req_addr;
  logic [    MASK_W-1:0] i_req_mask;
  logic [CHUNK_BITS-1:0] i_req_data;
  logic [  REQ_ID_W-1:0] i_req_id;
  logic [ TXN_TAG_W-1:0] i_req_tag;
  logic                  o_rsp_valid;
  logic                  i_rsp_ready;
  logic [           1:0] o_rsp_op;
  logic [  REQ_ID_W-1:0] o_rsp_id;
  logic [ TXN_TAG_W-1:0] o_rsp_tag;
  logic [CHUNK_BITS-1:0] o_rsp_data;
  logic                  o_rsp_error;
  logic                  i_psel;
  logic                  i_penable;
  logic                  i_pwrite;
  logic [APB_ADDR_W-1:0] i_paddr;
  logic [APB_DATA_W-1:0] i_pwdata;
  logic [APB_DATA_W-1:0] o_prdata;
  logic                  o_pready;
  logic                  o_pslverr;
  logic                  o_irq;
  logic                  o_awvalid;
  logic                  i_awready;
  logic [  AXI_ID_W-1:0] o_awid;
  logic [    ADDR_W-1:0] o_awaddr;
  logic [ AXI_LEN_W-1:0] o_awlen;
  logic [           2:0] o_awsize;
  logic [           1:0] o_awburst;
  logic [           3:0] o_awcache;
  logic [           2:0] o_awprot;
  logic [AXI_USER_W-1:0] o_awuser;
  logic                  o_wvalid;
  logic                  i_wready;
  logic [AXI_DATA_W-1:0] o_wdata;
  logic [AXI_STRB_W-1:0] o_wstrb;
  logic                  o_wlast;
  logic                  i_bvalid;
  logic                  o_bready;
  logic [  AXI_ID_W-1:0] i_bid;
  logic [           1:0] i_bresp;
  logic                  o_arvalid;
  logic                  i_arready;
  logic [  AXI_ID_W-1:0] o_arid;
  logic [    ADDR_W-1:0] o_araddr;
  logic [ AXI_LEN_W-1:0] o_arlen;
  logic [           2:0] o_arsize;
  logic [           1:0] o_arburst;
  logic [           3:0] o_arcache;
  logic [           2:0] o_arprot;
  logic [AXI_USER_W-1:0] o_aruser;
  logic                  i_rvalid;
  logic                  o_rready;
  logic [  AXI_ID_W-1:0] i_rid;
  logic [AXI_DATA_W-1:0] i_rdata;
  logic [           1:0] i_rresp;
  logic                  i_rlast;

  // CHECK STATE
  int                    errors;
  int                    cycle;  // cycles since reset ended, -1 in reset
  int                    first_ready;
  int                    accepted_at;
  int                    answered_at;
  logic [          10:0] control;

  bzm_top u_top (.*);

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = !i_clk;
  end

  assign control = {
    o_req_ready,
    o_rsp_valid,
    o_pready,
    o_pslverr,
    o_irq,
    o_awvalid,
    o_wvalid,
    o_wlast,
    o_bready,
    o_arvalid,
    o_rready
  };

  // STIMULUS AND CHECKS
  // Outputs are sampled at the falling edge, half a cycle away from the registers, and
  // inputs change just after the rising edge.
  initial begin
    errors      = 0;
    cycle       = -1;
    first_ready = -1;
    accepted_at = -1;
    answered_at = -1;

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
    i_awready   = 1'b1;
    i_wready    = 1'b1;
    i_bvalid    = 1'b0;
    i_bid       = '0;
    i_bresp     = '0;
    i_arready   = 1'b1;
    i_rvalid    = 1'b0;
    i_rid       = '0;
    i_rdata     = '0;
    i_rresp     = '0;
    i_rlast     = 1'b0;

    // reset
    repeat (RESET_CYCLES) begin
      @(negedge i_clk);
      if ($isunknown(control)) begin
        errors++;
        $display("x_reset_tb: control outputs %b unknown in reset", control);
      end else if (o_req_ready || o_rsp_valid || o_awvalid || o_wvalid || o_arvalid) begin
        errors++;
        $display("x_reset_tb: ready or valid high in reset (%b)", control);
      end
    end

    // Cycle 0 follows the last edge in reset. An acquire is offered from it on, and
    // ID is read with the setup phase in cycle 0.
    i_rst_n     = 1'b1;
    i_req_valid = 1'b1;
    i_req_op    = OP_ACQUIRE;
    i_req_scope = 2'(SCOPE_DEVICE);
    i_req_id    = ACQUIRE_ID;
    i_req_tag   = ACQUIRE_TAG;
    i_psel      = 1'b1;
    i_paddr     = '0;

    for (cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      if (cycle > 0) @(negedge i_clk);
      if ($isunknown(control)) begin
        errors++;
        if (errors <= 10) $display("x_reset_tb: cycle %0d, control outputs unknown: %b", cycle, control);
      end
      if (cycle == 1 && (o_prdata !== ID_VALUE || o_pslverr !== 1'b0)) begin
        errors++;
        $display("x_reset_tb: ID reads %h, PSLVERR %b", o_prdata, o_pslverr);
      end
      if (o_req_ready === 1'b1 && first_ready < 0) first_ready = cycle;
      if (i_req_valid && o_req_ready === 1'b1) accepted_at = cycle;
      if (o_rsp_valid === 1'b1) begin
        if (answered_at >= 0 || o_rsp_op !== RSP_ACQUIRE_ACK || o_rsp_id !== ACQUIRE_ID ||
            o_rsp_tag !== ACQUIRE_TAG || o_rsp_error !== 1'b0) begin
          errors++;
          $display("x_reset_tb: cycle %0d, unexpected response op %b id %0d tag %0d error %b", cycle,
                   o_rsp_op, o_rsp_id, o_rsp_tag, o_rsp_error);
        end
        answered_at = cycle;
      end

      // inputs of the next cycle
      @(posedge i_clk);
      #1;
      i_penable = cycle == 0;
      i_psel    = cycle == 0;
      if (accepted_at >= 0) i_req_valid = 1'b0;
    end

    // RESULTS
    if (first_ready != READY_CYCLE) begin
      errors++;
      $display("x_reset_tb: o_req_ready first high in cycle %0d after reset, expected %0d", first_ready,
               READY_CYCLE);
    end
    if (accepted_at != first_ready) begin
      errors++;
      $display("x_reset_tb: the acquire offered in the first cycle was accepted in cycle %0d", accepted_at);
    end
    if (answered_at < 0 || answered_at - accepted_at > ANSWER_LIMIT) begin
      errors++;
      $display("x_reset_tb: the acquire accepted in cycle %0d was answered in cycle %0d", accepted_at,
               answered_at);
    end
    $display("x_reset_tb: %0d cycles checked, ready from cycle %0d, acquire answered %0d cycles after acceptance",
             RUN_CYCLES, first_ready, answered_at - accepted_at);
    if (errors != 0) begin
      $error("x_reset_tb: FAIL, %0d errors", errors);
    end else begin
      $display("x_reset_tb: PASS");
    end
    $finish;
  end

endmodule
