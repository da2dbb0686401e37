// Proof harness of the MSHR queue at a reduced size.
module mshr_fifo_harness #(
  parameter int unsigned SMALL_DEPTH = 4,
  parameter int unsigned SMALL_WIDTH = 3
) (
  input logic                   i_clk,
  input logic                   i_write,
  input logic                   i_push,
  input logic [SMALL_WIDTH-1:0] i_data,
  input logic                   i_pop
);

  // RESET
  // Held for the first cycle only, from the initial value of the harness.
  logic             rst_n_r = 1'b0;
  logic             valid;
  logic [SMALL_WIDTH-1:0] data;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  bzm_mshr_fifo #(
    .DEPTH(SMALL_DEPTH),
    .WIDTH(SMALL_WIDTH)
  ) u_fifo (
    .i_clk  (i_clk),
    .i_rst_n(rst_n_r),
    .i_write(i_write),
    .i_push (i_push),
    .i_data (i_data),
    .i_pop  (i_pop),
    .o_valid(valid),
    .o_data (data)
  );

  bzm_mshr_fifo_check #(
    .DEPTH(SMALL_DEPTH),
    .WIDTH(SMALL_WIDTH)
  ) u_check (
    .i_clk  (i_clk),
    .i_rst_n(rst_n_r),
    .i_write(i_write),
    .i_push (i_push),
    .i_data (i_data),
    .i_pop  (i_pop),
    .o_valid(valid),
    .o_data (data)
  );

endmodule
