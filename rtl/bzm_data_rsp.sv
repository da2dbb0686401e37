// Response queue and the response port, with fence acknowledgments ahead of the queue.
module bzm_data_rsp
  import bzm_pkg::*;
#(
  parameter  int unsigned DEPTH   = 4,
  localparam int unsigned PTR_W   = $clog2(DEPTH),
  localparam int unsigned COUNT_W = PTR_W + 1
) (
  input  logic                       i_clk,
  input  logic                       i_rst_n,
  input  logic                       i_push_valid,
  input  rsp_head_t                  i_push_head,
  input  logic      [CHUNK_BITS-1:0] i_push_data,
  output logic      [   COUNT_W-1:0] o_count,
  input  logic                       i_fence_valid,
  input  rsp_head_t                  i_fence,
  output logic                       o_fence_ready,
  output logic                       o_rsp_valid,
  input  logic                       i_rsp_ready,
  output logic      [           1:0] o_rsp_op,
  output logic      [  REQ_ID_W-1:0] o_rsp_id,
  output logic      [ TXN_TAG_W-1:0] o_rsp_tag,
  output logic      [CHUNK_BITS-1:0] o_rsp_data,
  output logic                       o_rsp_error
);

  // QUEUE
  rsp_head_t                  head_r      [DEPTH];
  logic      [CHUNK_BITS-1:0] data_r      [DEPTH];
  logic      [     PTR_W-1:0] rd_ptr_r;
  logic      [     PTR_W-1:0] wr_ptr_r;
  logic      [   COUNT_W-1:0] count_r;
  logic                       pop;

  // OUTPUT REGISTER
  logic                       out_valid_r;
  rsp_head_t                  out_head_r;
  logic      [CHUNK_BITS-1:0] out_data_r;
  logic                       load;

  assign load          = !out_valid_r || i_rsp_ready;
  assign o_fence_ready = i_rst_n && load;
  assign pop           = load && !i_fence_valid && count_r != '0;
  assign o_count       = count_r;

  // QUEUE CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_ptr_r <= '0;
      wr_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push_valid) begin
        wr_ptr_r <= PTR_W'(wr_ptr_r + 1'b1);
      end
      if (pop) begin
        rd_ptr_r <= PTR_W'(rd_ptr_r + 1'b1);
      end
      count_r <= count_r + COUNT_W'(i_push_valid) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push_valid) begin
      head_r[wr_ptr_r] <= i_push_head;
      data_r[wr_ptr_r] <= i_push_data;
    end
  end

  // PORT
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (load) begin
      out_valid_r <= i_fence_valid || count_r != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load && i_fence_valid) begin
      out_head_r <= i_fence;
      out_data_r <= '0;
    end else if (pop) begin
      out_head_r <= head_r[rd_ptr_r];
      out_data_r <= head_r[rd_ptr_r].error ? '0 : data_r[rd_ptr_r];
    end
  end

  assign o_rsp_valid = out_valid_r;
  assign o_rsp_op    = out_head_r.op;
  assign o_rsp_id    = out_head_r.id;
  assign o_rsp_tag   = out_head_r.tag;
  assign o_rsp_data  = out_data_r;
  assign o_rsp_error = out_head_r.error;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push_valid |-> count_r < COUNT_W'(DEPTH) || pop)
  else $error("bzm_data_rsp: response queue overflow");
  a_push_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> !$isunknown(
    i_push_head
  ))
  else $error("bzm_data_rsp: unknown response header");
  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
    out_head_r
  ) && $stable(
    out_data_r
  ))
  else $error("bzm_data_rsp: response changed before it was taken");
  a_error_data_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && o_rsp_error |-> o_rsp_data == '0)
  else $error("bzm_data_rsp: error response with data");
  a_fence_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fence_valid && o_fence_ready |-> !$isunknown(
    i_fence
  ))
  else $error("bzm_data_rsp: unknown fence acknowledgment");

  // COVER POINTS
  c_response_stalled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && !i_rsp_ready);
`endif

endmodule
