// Tree-PLRU state of every set, held in flops and cleared by the tag walk.
module bzm_req_plru
  import bzm_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear_valid,
    input  logic [ SET_W-1:0] i_clear_set,
    input  logic [ SET_W-1:0] i_read_set,
    output logic [PLRU_W-1:0] o_read_bits,
    input  logic              i_update_valid,
    input  logic [ SET_W-1:0] i_update_set,
    input  logic [PLRU_W-1:0] i_update_bits
);

  logic [PLRU_W-1:0] bits_r[SETS];

  always_ff @(posedge i_clk) begin
    if (i_clear_valid) begin
      bits_r[i_clear_set] <= '0;
    end else if (i_update_valid) begin
      bits_r[i_update_set] <= i_update_bits;
    end
  end

  // The update of this cycle is forwarded to the lookup behind it.
  assign o_read_bits = i_update_valid && i_update_set == i_read_set ? i_update_bits : bits_r[i_read_set];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_update_in_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_valid |-> !i_update_valid)
  else $error("bzm_req_plru: update during the clear walk");
`endif

endmodule
