// Reference queue beside the MSHR queue, so every word leaves once and in push order.
module bzm_mshr_fifo_check #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 7
) (
  input logic             i_clk,
  input logic             i_rst_n,
  input logic             i_write,
  input logic             i_push,
  input logic [WIDTH-1:0] i_data,
  input logic             i_pop,
  input logic             o_valid,
  input logic [WIDTH-1:0] o_data
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // REFERENCE QUEUE
  // Entry 0 is the head, and a pop shifts the words down.
  logic [  WIDTH-1:0] ref_r    [DEPTH];
  logic [  WIDTH-1:0] ref_nxt  [DEPTH];
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] kept;

  assign kept = count_r - COUNT_W'(i_pop && count_r != '0);

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ref_nxt[i] = ref_r[i];
      if (i_pop && i + 1 < DEPTH) begin
        ref_nxt[i] = ref_r[i+1];
      end
      if (i_push && COUNT_W'(i) == kept) begin
        ref_nxt[i] = i_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= kept + COUNT_W'(i_push && 32'(kept) < DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    ref_r <= ref_nxt;
  end

  // PROPERTIES
`ifdef FORMAL
  // Environment: the unit's own rules for the queue.
  always_comb begin
    if (i_rst_n) begin
      assume (!i_push || i_write);
      assume (!i_push || 32'(count_r) < DEPTH || i_pop);
      assume (!i_write || 32'(count_r) < DEPTH || i_pop);
      assume (!i_pop || count_r != '0);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      p_valid : assert (o_valid == (count_r != '0));
      p_head : assert (count_r == '0 || o_data == ref_r[0]);
    end
  end
`else
  p_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == (count_r != '0))
  else $error("bzm_mshr_fifo_check: valid with %0d words held", count_r);

  p_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r != '0 |-> o_data == ref_r[0])
  else $error("bzm_mshr_fifo_check: head %0h, pushed %0h", o_data, ref_r[0]);
`endif

endmodule
