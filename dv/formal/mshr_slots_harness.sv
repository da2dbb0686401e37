// Proof harness of the target slot free list at a reduced size.
module mshr_slots_harness
  import bzm_pkg::*;
(
  input logic                i_clk,
  input logic                i_take,
  input logic                i_give,
  input logic [TARGET_W-1:0] i_give_slot
);

  // RESET
  // Held for the first cycle only, from the initial value of the harness.
  logic                    rst_n_r = 1'b0;
  logic [    TARGET_W-1:0] slot;
  logic [TARGET_CNT_W-1:0] free_count;

  always_ff @(posedge i_clk) begin
    rst_n_r <= 1'b1;
  end

  bzm_mshr_slots u_slots (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n_r),
    .i_take      (i_take),
    .o_slot      (slot),
    .o_free_count(free_count),
    .i_give      (i_give),
    .i_give_slot (i_give_slot)
  );

  bzm_mshr_slots_check u_check (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n_r),
    .i_take      (i_take),
    .o_slot      (slot),
    .o_free_count(free_count),
    .i_give      (i_give),
    .i_give_slot (i_give_slot)
  );

endmodule
