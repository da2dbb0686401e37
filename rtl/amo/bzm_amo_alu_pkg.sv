// Adders of the lane ALU, written as parallel-prefix trees.
package bzm_amo_alu_pkg;

  // 32-bit sum and carry out, Sklansky prefix of generate and propagate
  function automatic logic [32:0] add32(input logic [31:0] a, input logic [31:0] b, input logic carry_in);
    logic [31:0] generate_bits, propagate_bits, g, p, carry;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    g = generate_bits;
    p = propagate_bits;
    g[0] = generate_bits[0] | (propagate_bits[0] & carry_in);
    for (int level = 0; level < 5; level++) begin
      logic [31:0] g_next, p_next;
      g_next = g;
      p_next = p;
      for (int i = 0; i < 32; i++) begin
        if ((i >> level) % 2 == 1) begin
          logic [4:0] j;
          j = 5'(((i >> level) << level) - 1);
          g_next[i] = g[i] | (p[i] & g[j]);
          p_next[i] = p[i] & p[j];
        end
      end
      g = g_next;
      p = p_next;
    end
    carry = {g[30:0], carry_in};
    return {g[31], propagate_bits ^ carry};
  endfunction

  // a < b for unsigned values, from the carry alone
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic below32(input logic [31:0] a, input logic [31:0] b);
    logic [32:0] difference;
    difference = add32(a, ~b, 1'b1);
    return !difference[32];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
