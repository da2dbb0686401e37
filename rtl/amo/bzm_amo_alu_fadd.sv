// One lane of the F32 adder: alignment in the first stage, sum, normalization and rounding in the second.
module bzm_amo_alu_fadd
  import bzm_amo_alu_pkg::*;
#(
    parameter int unsigned SOURCES = 4
) (
    input  logic                     i_clk,
    input  logic                     i_load,
    input  logic [SOURCES-1:0][31:0] i_a,       // candidates of the first addend
    input  logic [SOURCES-1:0]       i_select,  // one-hot
    input  logic [31:0]              i_b,
    output logic [31:0]              o_sum
);

  localparam logic [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  typedef struct packed {
    logic        special;        // the sum is special_value
    logic [31:0] special_value;
    logic        sign;           // sign of the larger magnitude
    logic [7:0]  exp;            // its exponent
    logic [23:0] big;            // its significand
    logic [26:0] addend;         // smaller significand, aligned, inverted for a subtraction
    logic        subtract;
  } stage_t;

  // FIRST STAGE
  logic [31:0] a;
  logic        a_sign, b_sign;
  logic [ 7:0] a_exp, b_exp;
  logic [22:0] a_frac, b_frac;
  logic        a_zero, b_zero, a_inf, b_inf, a_nan, b_nan;
  logic [ 8:0] diff_ab;
  logic [ 7:0] diff_ba;
  logic        exp_equal, frac_less, swap_exp, swap;
  logic [ 7:0] distance;
  logic        distance_far;
  logic [23:0] shift_in;
  logic [49:0] shifted;
  logic [26:0] aligned_far, aligned_equal;
  stage_t      stage_d, stage_q;

  // The exponent differences and the fraction compare are formed for every candidate,
  // so they do not wait for the forwarding select, which comes late.
  always_comb begin
    a         = '0;
    diff_ab   = '0;
    diff_ba   = '0;
    exp_equal = 1'b0;
    frac_less = 1'b0;
    for (int k = 0; k < SOURCES; k++) begin
      if (i_select[k]) begin
        a         = a | i_a[k];
        diff_ab   = diff_ab | 9'(add32({24'd0, i_a[k][30:23]}, ~{24'd0, i_b[30:23]}, 1'b1));
        diff_ba   = diff_ba | 8'(add32({24'd0, i_b[30:23]}, ~{24'd0, i_a[k][30:23]}, 1'b1));
        exp_equal = exp_equal | (i_a[k][30:23] == i_b[30:23]);
        frac_less = frac_less | below32({9'd0, i_a[k][22:0]}, {9'd0, i_b[22:0]});
      end
    end
  end

  assign {a_sign, a_exp, a_frac} = a;
  assign {b_sign, b_exp, b_frac} = i_b;

  // Subnormal inputs are zeros of their sign.
  assign a_zero = a_exp == 8'd0;
  assign b_zero = b_exp == 8'd0;
  assign a_inf  = a_exp == 8'hFF && a_frac == '0;
  assign b_inf  = b_exp == 8'hFF && b_frac == '0;
  assign a_nan  = a_exp == 8'hFF && a_frac != '0;
  assign b_nan  = b_exp == 8'hFF && b_frac != '0;

  assign swap_exp     = diff_ab[8];
  assign swap         = exp_equal ? frac_less : swap_exp;
  assign distance     = swap_exp ? diff_ba : diff_ab[7:0];
  assign distance_far = distance[7:5] != '0;
  assign shift_in     = swap_exp ? {1'b1, a_frac} : {1'b1, b_frac};
  assign shifted      = {shift_in, 26'd0} >> distance[4:0];

  // From 27 places on every bit of the smaller significand is sticky. Equal exponents
  // need no shift, so their order comes from the fraction compare alone.
  assign aligned_far   = distance_far ? 27'd1 : {shifted[49:24], |shifted[23:0]};
  assign aligned_equal = {frac_less ? {1'b1, a_frac} : {1'b1, b_frac}, 3'd0};

  always_comb begin
    stage_d          = '0;
    stage_d.sign     = swap ? b_sign : a_sign;
    stage_d.exp      = swap ? b_exp : a_exp;
    stage_d.big      = swap ? {1'b1, b_frac} : {1'b1, a_frac};
    stage_d.subtract = a_sign != b_sign;
    stage_d.addend   = (exp_equal ? aligned_equal : aligned_far) ^ {27{stage_d.subtract}};

    // SPECIAL OPERANDS
    stage_d.special = a_zero || b_zero || a_inf || b_inf || a_nan || b_nan;
    if (a_nan || b_nan || (a_inf && b_inf && a_sign != b_sign)) begin
      stage_d.special_value = CANONICAL_NAN;
    end else if (a_inf) begin
      stage_d.special_value = a;
    end else if (b_inf) begin
      stage_d.special_value = i_b;
    end else if (a_zero && b_zero) begin
      stage_d.special_value = {a_sign && b_sign, 31'd0};
    end else if (a_zero) begin
      stage_d.special_value = i_b;
    end else begin
      stage_d.special_value = a;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      stage_q <= stage_d;
    end
  end

  // SECOND STAGE
  localparam int unsigned RIGHT = 0;  // carry out of the sum
  localparam int unsigned LEVEL = 1;
  localparam int unsigned LEFT = 2;  // one place of cancellation

  logic [27:0]       sum;
  logic [28:0]       addend_word;
  logic [2:0][28:0]  sum_up;
  logic [2:0][23:0]  place_mant;
  logic [2:0]        place_guard, place_sticky, place_up;
  // The leading one of a significand is implied in the packed sum.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0][24:0]  place_round;
  logic [25:0]       cancel_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2:0][31:0]  place_sum;
  logic [ 7:0]       exp_up, exp_up2, exp_down;
  logic              cancel, zero_sum;

  // COMPOUND SUM
  // The sum is formed beside the sum plus one unit of each placement, so rounding is a
  // select. A difference is never negative, so the sign-extended words stay exact.
  assign addend_word = {{2{stage_q.subtract}}, stage_q.addend};
  assign sum         = 28'({1'b0, stage_q.big, 3'd0} + addend_word[27:0] + 28'(stage_q.subtract));

  for (genvar k = 0; k < 3; k++) begin : g_up
    assign sum_up[k] = {2'b00, stage_q.big, 3'd0} + addend_word + 29'(stage_q.subtract) + 29'(1 << (4 - k));
  end

  assign place_mant[RIGHT]   = sum[27:4];
  assign place_guard[RIGHT]  = sum[3];
  assign place_sticky[RIGHT] = |sum[2:0];
  assign place_mant[LEVEL]   = sum[26:3];
  assign place_guard[LEVEL]  = sum[2];
  assign place_sticky[LEVEL] = |sum[1:0];
  assign place_mant[LEFT]    = sum[25:2];
  assign place_guard[LEFT]   = sum[1];
  assign place_sticky[LEFT]  = sum[0];

  assign exp_up   = stage_q.exp + 8'd1;
  assign exp_up2  = stage_q.exp + 8'd2;
  assign exp_down = stage_q.exp - 8'd1;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      place_up[k]    = place_guard[k] && (place_sticky[k] || place_mant[k][0]);
      place_round[k] = place_up[k] ? sum_up[k][4-k +: 25] : {1'b0, place_mant[k]};
    end

    // A rounding carry leaves a zero fraction, so an exponent that it takes to 255 is
    // already infinity. Only a carry out of the sum at exponent 254 is forced. The larger
    // input is normal, so a left placement below the normal range is exact.
    if (stage_q.exp == 8'd254) begin
      place_sum[RIGHT] = {stage_q.sign, 8'hFF, 23'd0};
    end else begin
      place_sum[RIGHT] = {stage_q.sign, place_round[RIGHT][24] ? exp_up2 : exp_up, place_round[RIGHT][22:0]};
    end
    place_sum[LEVEL] = {stage_q.sign, place_round[LEVEL][24] ? exp_up : stage_q.exp,
                        place_round[LEVEL][22:0]};
    if (stage_q.exp == 8'd1) begin
      place_sum[LEFT] = {stage_q.sign, 31'd0};
    end else begin
      place_sum[LEFT] = {stage_q.sign, place_round[LEFT][24] ? stage_q.exp : exp_down,
                         place_round[LEFT][22:0]};
    end
  end

  // A cancellation of two places or more leaves an exact sum, so it needs no rounding.
  // A sum of zero comes only from equal operands of opposite signs, which the registered
  // operands show without waiting for the adder.
  assign cancel   = sum[27:25] == 3'b000;
  assign zero_sum = stage_q.subtract && stage_q.addend == ~{stage_q.big, 3'd0};

  // LEADING ZERO ANTICIPATION
  // The place of the leading one is guessed from the operands beside the adder. Below the
  // first place where they differ, the sum cancels through every place where only the
  // subtrahend has a one, and the first other place ends the run. The guess is exact or
  // one short, which the sum bit at the guessed place tells. That bit is picked with the
  // one-hot place rather than the shifted sum, because the shifter's selects fan out widely
  // and come late.
  logic [26:0] minuend;
  logic [25:0] run_end;
  logic [26:0] above;  // a run ends at this place or higher
  logic [26:0] lead;  // guessed place of the leading one, one-hot
  logic [ 4:0] guess;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [25:0] guess_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ 7:0] guess_exp, guess_exp_less;
  logic        guess_tiny, guess_tiny_less, guess_short;

  assign minuend = {stage_q.big, 3'd0};

  always_comb begin
    for (int i = 0; i < 26; i++) begin
      run_end[i] = minuend[i+1] == stage_q.addend[i+1] && !(!minuend[i] && !stage_q.addend[i]);
    end

    above = {1'b0, run_end};
    for (int span = 1; span < 27; span = 2 * span) begin
      above = above | (above >> span);
    end

    lead[0] = !above[0];
    for (int q = 1; q < 27; q++) begin
      lead[q] = run_end[q-1] && !above[q];
    end

    guess = '0;
    for (int q = 0; q < 27; q++) begin
      guess = guess | (lead[q] ? 5'(26 - q) : 5'd0);
    end
  end

  assign guess_exp       = stage_q.exp - {3'd0, guess};
  assign guess_exp_less  = stage_q.exp - {3'd0, guess} - 8'd1;
  assign guess_tiny      = stage_q.exp[7:5] == '0 && guess >= stage_q.exp[4:0];
  assign guess_tiny_less = stage_q.exp[7:5] == '0 && 6'(guess) + 6'd1 >= {1'b0, stage_q.exp[4:0]};
  assign guess_short     = (lead & sum[26:0]) == '0;
  assign guess_norm      = sum[25:0] << guess;
  assign cancel_norm     = guess_short ? {guess_norm[24:0], 1'b0} : guess_norm;

  always_comb begin
    if (stage_q.special) begin
      o_sum = stage_q.special_value;
    end else if (zero_sum) begin
      o_sum = 32'd0;
    end else if (cancel) begin
      if (guess_short ? guess_tiny_less : guess_tiny) begin
        o_sum = {stage_q.sign, 31'd0};
      end else begin
        o_sum = {stage_q.sign, guess_short ? guess_exp_less : guess_exp, cancel_norm[25:3]};
      end
    end else if (sum[27]) begin
      o_sum = place_sum[RIGHT];
    end else if (sum[26]) begin
      o_sum = place_sum[LEVEL];
    end else begin
      o_sum = place_sum[LEFT];
    end
  end

endmodule
