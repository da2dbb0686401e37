// Ownership record of the target slots, so no slot is handed out twice and the free count holds.
module bzm_mshr_slots_check
  import bzm_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_take,
  input logic [    TARGET_W-1:0] o_slot,
  input logic [TARGET_CNT_W-1:0] o_free_count,
  input logic                    i_give,
  input logic [    TARGET_W-1:0] i_give_slot
);

  // OWNED SLOTS
  logic [    TARGETS-1:0] owned_r;
  logic [TARGET_CNT_W-1:0] owned_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r <= '0;
    end else begin
      if (i_take) begin
        owned_r[o_slot] <= 1'b1;
      end
      if (i_give) begin
        owned_r[i_give_slot] <= 1'b0;
      end
    end
  end

  assign owned_count = TARGET_CNT_W'($countones(owned_r));

  // PROPERTIES
`ifdef FORMAL
  // Environment: a take only while the count shows a free slot, a give only of an owned slot.
  always_comb begin
    if (i_rst_n) begin
      assume (!i_take || o_free_count != '0);
      assume (!i_give || owned_r[i_give_slot]);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      p_take_free : assert (!i_take || !owned_r[o_slot]);
      p_count : assert (32'(o_free_count) + 32'(owned_count) == TARGETS);
    end
  end
`else
  p_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !owned_r[o_slot])
  else $error("bzm_mshr_slots_check: slot %0d handed out while owned", o_slot);

  p_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(o_free_count) + 32'(owned_count) == TARGETS)
  else $error("bzm_mshr_slots_check: %0d free with %0d owned", o_free_count, owned_count);
`endif

endmodule
