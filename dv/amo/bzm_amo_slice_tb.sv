// Testbench top that places the atomic unit in front of the slice.
module bzm_amo_slice_tb (
    input logic i_clk,
    input logic i_rst_n,

    // UPSTREAM REQUEST
    input  logic         i_req_valid,
    output logic         o_req_ready,
    input  logic [  2:0] i_req_op,
    input  logic [  1:0] i_req_scope,
    input  logic [ 47:0] i_req_addr,
    input  logic [ 63:0] i_req_mask,
    input  logic [511:0] i_req_data,
    input  logic [511:0] i_req_cmp,
    input  logic [  3:0] i_req_amo_op,
    input  logic [  2:0] i_req_amo_type,
    input  logic [  1:0] i_req_sem,
    input  logic [  5:0] i_req_id,
    input  logic [  7:0] i_req_tag,

    // UPSTREAM RESPONSE
    output logic         o_rsp_valid,
    input  logic         i_rsp_ready,
    output logic [  1:0] o_rsp_op,
    output logic [  5:0] o_rsp_id,
    output logic [  7:0] o_rsp_tag,
    output logic [511:0] o_rsp_data,
    output logic         o_rsp_error,

    // UNIT APB
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    output logic [31:0] o_prdata,
    output logic        o_pready,
    output logic        o_pslverr,
    output logic        o_irq,

    // SLICE APB
    input  logic        i_slice_psel,
    input  logic        i_slice_penable,
    input  logic        i_slice_pwrite,
    input  logic [11:0] i_slice_paddr,
    input  logic [31:0] i_slice_pwdata,
    output logic [31:0] o_slice_prdata,
    output logic        o_slice_pready,
    output logic        o_slice_pslverr,
    output logic        o_slice_irq,

    // UNIT AXI
    output logic         o_awvalid,
    input  logic         i_awready,
    output logic [  4:0] o_awid,
    output logic [ 47:0] o_awaddr,
    output logic [  7:0] o_awlen,
    output logic [  2:0] o_awsize,
    output logic [  1:0] o_awburst,
    output logic [  3:0] o_awcache,
    output logic [  2:0] o_awprot,
    output logic [  5:0] o_awatop,
    output logic [  4:0] o_awuser,
    output logic         o_wvalid,
    input  logic         i_wready,
    output logic [255:0] o_wdata,
    output logic [ 31:0] o_wstrb,
    output logic         o_wlast,
    input  logic         i_bvalid,
    output logic         o_bready,
    input  logic [  4:0] i_bid,
    input  logic [  1:0] i_bresp,
    input  logic         i_rvalid,
    output logic         o_rready,
    input  logic [  4:0] i_rid,
    input  logic [255:0] i_rdata,
    input  logic [  1:0] i_rresp,
    input  logic         i_rlast,

    // SLICE AXI
    output logic         o_slice_awvalid,
    input  logic         i_slice_awready,
    output logic [  6:0] o_slice_awid,
    output logic [ 47:0] o_slice_awaddr,
    output logic [  7:0] o_slice_awlen,
    output logic [  2:0] o_slice_awsize,
    output logic [  1:0] o_slice_awburst,
    output logic [  3:0] o_slice_awcache,
    output logic [  2:0] o_slice_awprot,
    output logic [  1:0] o_slice_awuser,
    output logic         o_slice_wvalid,
    input  logic         i_slice_wready,
    output logic [255:0] o_slice_wdata,
    output logic [ 31:0] o_slice_wstrb,
    output logic         o_slice_wlast,
    input  logic         i_slice_bvalid,
    output logic         o_slice_bready,
    input  logic [  6:0] i_slice_bid,
    input  logic [  1:0] i_slice_bresp,
    output logic         o_slice_arvalid,
    input  logic         i_slice_arready,
    output logic [  6:0] o_slice_arid,
    output logic [ 47:0] o_slice_araddr,
    output logic [  7:0] o_slice_arlen,
    output logic [  2:0] o_slice_arsize,
    output logic [  1:0] o_slice_arburst,
    output logic [  3:0] o_slice_arcache,
    output logic [  2:0] o_slice_arprot,
    output logic [  1:0] o_slice_aruser,
    input  logic         i_slice_rvalid,
    output logic         o_slice_rready,
    input  logic [  6:0] i_slice_rid,
    input  logic [255:0] i_slice_rdata,
    input  logic [  1:0] i_slice_rresp,
    input  logic         i_slice_rlast,

    // SLICE PORT MONITOR
    output logic         o_mon_req_valid,
    output logic         o_mon_req_ready,
    output logic [  2:0] o_mon_req_op,
    output logic [  1:0] o_mon_req_scope,
    output logic [ 47:0] o_mon_req_addr,
    output logic [ 63:0] o_mon_req_mask,
    output logic [511:0] o_mon_req_data,
    output logic [  5:0] o_mon_req_id,
    output logic [  7:0] o_mon_req_tag,
    output logic         o_mon_rsp_valid,
    output logic         o_mon_rsp_ready,
    output logic [  1:0] o_mon_rsp_op,
    output logic [  5:0] o_mon_rsp_id,
    output logic [  7:0] o_mon_rsp_tag,
    output logic         o_mon_rsp_error
);

  // SLICE PORT BETWEEN THE TWO
  logic         dn_req_valid;
  logic         dn_req_ready;
  logic [  2:0] dn_req_op;
  logic [  1:0] dn_req_scope;
  logic [ 47:0] dn_req_addr;
  logic [ 63:0] dn_req_mask;
  logic [511:0] dn_req_data;
  logic [  5:0] dn_req_id;
  logic [  7:0] dn_req_tag;
  logic         dn_rsp_valid;
  logic         dn_rsp_ready;
  logic [  1:0] dn_rsp_op;
  logic [  5:0] dn_rsp_id;
  logic [  7:0] dn_rsp_tag;
  logic [511:0] dn_rsp_data;
  logic         dn_rsp_error;

  assign o_mon_req_valid = dn_req_valid;
  assign o_mon_req_ready = dn_req_ready;
  assign o_mon_req_op    = dn_req_op;
  assign o_mon_req_scope = dn_req_scope;
  assign o_mon_req_addr  = dn_req_addr;
  assign o_mon_req_mask  = dn_req_mask;
  assign o_mon_req_data  = dn_req_data;
  assign o_mon_req_id    = dn_req_id;
  assign o_mon_req_tag   = dn_req_tag;
  assign o_mon_rsp_valid = dn_rsp_valid;
  assign o_mon_rsp_ready = dn_rsp_ready;
  assign o_mon_rsp_op    = dn_rsp_op;
  assign o_mon_rsp_id    = dn_rsp_id;
  assign o_mon_rsp_tag   = dn_rsp_tag;
  assign o_mon_rsp_error = dn_rsp_error;

  bzm_amo_top u_amo (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (o_req_ready),
      .i_req_op      (i_req_op),
      .i_req_scope   (i_req_scope),
      .i_req_addr    (i_req_addr),
      .i_req_mask    (i_req_mask),
      .i_req_data    (i_req_data),
      .i_req_cmp     (i_req_cmp),
      .i_req_amo_op  (i_req_amo_op),
      .i_req_amo_type(i_req_amo_type),
      .i_req_sem     (i_req_sem),
      .i_req_id      (i_req_id),
      .i_req_tag     (i_req_tag),
      .o_rsp_valid   (o_rsp_valid),
      .i_rsp_ready   (i_rsp_ready),
      .o_rsp_op      (o_rsp_op),
      .o_rsp_id      (o_rsp_id),
      .o_rsp_tag     (o_rsp_tag),
      .o_rsp_data    (o_rsp_data),
      .o_rsp_error   (o_rsp_error),
      .o_dn_req_valid(dn_req_valid),
      .i_dn_req_ready(dn_req_ready),
      .o_dn_req_op   (dn_req_op),
      .o_dn_req_scope(dn_req_scope),
      .o_dn_req_addr (dn_req_addr),
      .o_dn_req_mask (dn_req_mask),
      .o_dn_req_data (dn_req_data),
      .o_dn_req_id   (dn_req_id),
      .o_dn_req_tag  (dn_req_tag),
      .i_dn_rsp_valid(dn_rsp_valid),
      .o_dn_rsp_ready(dn_rsp_ready),
      .i_dn_rsp_op   (dn_rsp_op),
      .i_dn_rsp_id   (dn_rsp_id),
      .i_dn_rsp_tag  (dn_rsp_tag),
      .i_dn_rsp_data (dn_rsp_data),
      .i_dn_rsp_error(dn_rsp_error),
      .i_psel        (i_psel),
      .i_penable     (i_penable),
      .i_pwrite      (i_pwrite),
      .i_paddr       (i_paddr),
      .i_pwdata      (i_pwdata),
      .o_prdata      (o_prdata),
      .o_pready      (o_pready),
      .o_pslverr     (o_pslverr),
      .o_irq         (o_irq),
      .o_awvalid     (o_awvalid),
      .i_awready     (i_awready),
      .o_awid        (o_awid),
      .o_awaddr      (o_awaddr),
      .o_awlen       (o_awlen),
      .o_awsize      (o_awsize),
      .o_awburst     (o_awburst),
      .o_awcache     (o_awcache),
      .o_awprot      (o_awprot),
      .o_awatop      (o_awatop),
      .o_awuser      (o_awuser),
      .o_wvalid      (o_wvalid),
      .i_wready      (i_wready),
      .o_wdata       (o_wdata),
      .o_wstrb       (o_wstrb),
      .o_wlast       (o_wlast),
      .i_bvalid      (i_bvalid),
      .o_bready      (o_bready),
      .i_bid         (i_bid),
      .i_bresp       (i_bresp),
      .i_rvalid      (i_rvalid),
      .o_rready      (o_rready),
      .i_rid         (i_rid),
      .i_rdata       (i_rdata),
      .i_rresp       (i_rresp),
      .i_rlast       (i_rlast)
  );

  bzm_top u_slice (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req_valid(dn_req_valid),
      .o_req_ready(dn_req_ready),
      .i_req_op   (dn_req_op),
      .i_req_scope(dn_req_scope),
      .i_req_addr (dn_req_addr),
      .i_req_mask (dn_req_mask),
      .i_req_data (dn_req_data),
      .i_req_id   (dn_req_id),
      .i_req_tag  (dn_req_tag),
      .o_rsp_valid(dn_rsp_valid),
      .i_rsp_ready(dn_rsp_ready),
      .o_rsp_op   (dn_rsp_op),
      .o_rsp_id   (dn_rsp_id),
      .o_rsp_tag  (dn_rsp_tag),
      .o_rsp_data (dn_rsp_data),
      .o_rsp_error(dn_rsp_error),
      .i_psel     (i_slice_psel),
      .i_penable  (i_slice_penable),
      .i_pwrite   (i_slice_pwrite),
      .i_paddr    (i_slice_paddr),
      .i_pwdata   (i_slice_pwdata),
      .o_prdata   (o_slice_prdata),
      .o_pready   (o_slice_pready),
      .o_pslverr  (o_slice_pslverr),
      .o_irq      (o_slice_irq),
      .o_awvalid  (o_slice_awvalid),
      .i_awready  (i_slice_awready),
      .o_awid     (o_slice_awid),
      .o_awaddr   (o_slice_awaddr),
      .o_awlen    (o_slice_awlen),
      .o_awsize   (o_slice_awsize),
      .o_awburst  (o_slice_awburst),
      .o_awcache  (o_slice_awcache),
      .o_awprot   (o_slice_awprot),
      .o_awuser   (o_slice_awuser),
      .o_wvalid   (o_slice_wvalid),
      .i_wready   (i_slice_wready),
      .o_wdata    (o_slice_wdata),
      .o_wstrb    (o_slice_wstrb),
      .o_wlast    (o_slice_wlast),
      .i_bvalid   (i_slice_bvalid),
      .o_bready   (o_slice_bready),
      .i_bid      (i_slice_bid),
      .i_bresp    (i_slice_bresp),
      .o_arvalid  (o_slice_arvalid),
      .i_arready  (i_slice_arready),
      .o_arid     (o_slice_arid),
      .o_araddr   (o_slice_araddr),
      .o_arlen    (o_slice_arlen),
      .o_arsize   (o_slice_arsize),
      .o_arburst  (o_slice_arburst),
      .o_arcache  (o_slice_arcache),
      .o_arprot   (o_slice_arprot),
      .o_aruser   (o_slice_aruser),
      .i_rvalid   (i_slice_rvalid),
      .o_rready   (o_slice_rready),
      .i_rid      (i_slice_rid),
      .i_rdata    (i_slice_rdata),
      .i_rresp    (i_slice_rresp),
      .i_rlast    (i_slice_rlast)
  );

endmodule
