// Flat ports around bzm_amo_alu for the C++ testbench.
module alu_harness
  import bzm_amo_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,

    input  logic                  i_valid,
    output logic                  o_ready,
    input  logic [BUF_W-1:0]      i_entry,
    input  logic [MASK_W-1:0]     i_mask,
    input  logic [3:0]            i_amo_op,
    input  logic [2:0]            i_amo_type,
    input  logic                  i_reduce,
    input  logic [CHUNK_BITS-1:0] i_operand,
    input  logic [CHUNK_BITS-1:0] i_cmp,
    input  logic [CHUNK_BITS-1:0] i_old,
    input  logic [REQ_ID_W-1:0]   i_id,
    input  logic [TXN_TAG_W-1:0]  i_tag,
    input  logic                  i_acquire,
    input  logic [1:0]            i_scope,

    output logic                  o_wr_valid,
    output logic [BUF_W-1:0]      o_wr_entry,
    output logic [MASK_W-1:0]     o_wr_mask,
    output logic [CHUNK_BITS-1:0] o_wr_data,

    output logic                  o_rsp_valid,
    input  logic                  i_rsp_ready,
    output logic [1:0]            o_rsp_op,
    output logic [REQ_ID_W-1:0]   o_rsp_id,
    output logic [TXN_TAG_W-1:0]  o_rsp_tag,
    output logic [CHUNK_BITS-1:0] o_rsp_data,
    output logic                  o_rsp_error,
    output logic                  o_rsp_acquire,
    output logic [1:0]            o_rsp_scope
);

  alu_op_t    op;
  alu_write_t wr;
  amo_rsp_t   rsp;

  always_comb begin
    op          = '0;
    op.entry    = i_entry;
    op.mask     = i_mask;
    op.amo_op   = amo_op_e'(i_amo_op);
    op.amo_type = amo_type_e'(i_amo_type);
    op.reduce   = i_reduce;
    op.operand  = i_operand;
    op.cmp      = i_cmp;
    op.old      = i_old;
    op.id       = i_id;
    op.tag      = i_tag;
    op.acquire  = i_acquire;
    op.scope    = bzm_pkg::scope_e'(i_scope);
  end

  bzm_amo_alu u_alu (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (i_valid),
      .o_ready    (o_ready),
      .i_op       (op),
      .o_wr_valid (o_wr_valid),
      .o_wr       (wr),
      .o_rsp_valid(o_rsp_valid),
      .i_rsp_ready(i_rsp_ready),
      .o_rsp      (rsp)
  );

  assign o_wr_entry    = wr.entry;
  assign o_wr_mask     = wr.mask;
  assign o_wr_data     = wr.data;
  assign o_rsp_op      = rsp.rsp.op;
  assign o_rsp_id      = rsp.rsp.id;
  assign o_rsp_tag     = rsp.rsp.tag;
  assign o_rsp_data    = rsp.rsp.data;
  assign o_rsp_error   = rsp.rsp.error;
  assign o_rsp_acquire = rsp.acquire;
  assign o_rsp_scope   = rsp.scope;

endmodule
