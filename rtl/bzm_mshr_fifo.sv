// Flop FIFO of MSHR entry numbers, used for the read-issue and walk queues.
module bzm_mshr_fifo #(
    parameter  int unsigned DEPTH   = 128,
    parameter  int unsigned WIDTH   = 7,
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_write,  // i_data is a word to keep, checked against the room
    input  logic             i_push,   // keep the stored word, with i_write
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  // STORAGE
  // The tail slot takes i_data in every cycle the queue has room, and the word is
  // kept only by i_push, so neither the late write nor the late push decision reaches
  // the slot enables. Each pointer carries a lap bit, so empty and full come from a
  // compare and no count is kept.
  logic [  WIDTH-1:0] slot_r     [DEPTH];
  logic [INDEX_W-1:0] head_r;
  logic [INDEX_W-1:0] tail_r;
  logic               head_lap_r;
  logic               tail_lap_r;
  logic               head_wrap;
  logic               tail_wrap;
  logic               full;

  assign head_wrap = 32'(head_r) == DEPTH - 1;
  assign tail_wrap = 32'(tail_r) == DEPTH - 1;
  assign full      = head_r == tail_r && head_lap_r != tail_lap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < DEPTH; i++) begin
        slot_r[i] <= '0;
      end
      head_r     <= '0;
      tail_r     <= '0;
      head_lap_r <= 1'b0;
      tail_lap_r <= 1'b0;
    end else begin
      if (!full || i_pop) begin
        slot_r[tail_r] <= i_data;
      end
      if (i_push) begin
        tail_r     <= tail_wrap ? '0 : tail_r + 1'b1;
        tail_lap_r <= tail_lap_r ^ tail_wrap;
      end
      if (i_pop) begin
        head_r     <= head_wrap ? '0 : head_r + 1'b1;
        head_lap_r <= head_lap_r ^ head_wrap;
      end
    end
  end

  assign o_valid = head_r != tail_r || head_lap_r != tail_lap_r;
  assign o_data  = slot_r[head_r];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !full || i_pop)
  else $error("bzm_mshr_fifo: push into a full queue");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("bzm_mshr_fifo: pop from an empty queue");
  a_push_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_write)
  else $error("bzm_mshr_fifo: push of a word that was not written");
  a_write_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !full || i_pop)
  else $error("bzm_mshr_fifo: write over the head of a full queue");
`endif

endmodule
