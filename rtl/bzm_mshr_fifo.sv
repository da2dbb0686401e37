// Flop FIFO of MSHR entry numbers, used for the read-issue and walk queues.
module bzm_mshr_fifo #(
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned WIDTH   = 7,
    localparam int unsigned INDEX_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  // STORAGE
  logic [  WIDTH-1:0] slot_r  [DEPTH];
  logic [INDEX_W-1:0] head_r;
  logic [INDEX_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        slot_r[i] <= '0;
      end
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (i_push) begin
        slot_r[tail_r] <= i_data;
        tail_r         <= (32'(tail_r) == DEPTH - 1) ? '0 : tail_r + 1'b1;
      end
      if (i_pop) begin
        head_r <= (32'(head_r) == DEPTH - 1) ? '0 : head_r + 1'b1;
      end
      if (i_push && !i_pop) begin
        count_r <= count_r + 1'b1;
      end else if (i_pop && !i_push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  assign o_valid = count_r != '0;
  assign o_data  = slot_r[head_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (32'(count_r) < DEPTH || i_pop))
  else $error("bzm_mshr_fifo: push into a full queue");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("bzm_mshr_fifo: pop from an empty queue");
`endif

endmodule
