// Lane ALU of the atomic unit: sixteen 32-bit lanes, paired for 64-bit types, with result forwarding.
module bzm_amo_alu
  import bzm_amo_pkg::*;
  import bzm_amo_alu_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,

    input  logic       i_valid,
    output logic       o_ready,
    input  alu_op_t    i_op,

    output logic       o_wr_valid,
    output alu_write_t o_wr,

    output logic       o_rsp_valid,
    input  logic       i_rsp_ready,
    output amo_rsp_t   o_rsp
);

  // INTEGER RESULT OF ONE LANE PAIR
  // Both halves are formed for each carry into the upper one, so a 64-bit add costs
  // one 32-bit add and a select.
  function automatic logic [63:0] pair_result(input amo_op_e op, input amo_type_e kind,
                                              input logic [63:0] a, input logic [63:0] b,
                                              input logic [63:0] c);
    logic        wide, signed_cmp;
    logic [31:0] add_lo, add_hi;
    logic [32:0] sum_lo;
    logic [31:0] sum_hi, sum_hi_carry;
    logic [63:0] sum;
    logic        below_lo, below_hi;
    logic        less_lo, less_hi, eq_lo, eq_hi, zero_lo, zero_hi, same_lo, same_hi;
    logic [ 1:0] less, equal, zero, same;
    logic [63:0] result;

    wide       = kind == TYPE_U64 || kind == TYPE_S64;
    signed_cmp = kind == TYPE_S32 || kind == TYPE_S64;

    // addend of ADD, INC and DEC
    case (op)
      AMO_INC: begin
        add_lo = 32'd1;
        add_hi = wide ? 32'd0 : 32'd1;
      end
      AMO_DEC: begin
        add_lo = '1;
        add_hi = '1;
      end
      default: begin
        add_lo = b[31:0];
        add_hi = b[63:32];
      end
    endcase
    sum_lo       = add32(a[31:0], add_lo, 1'b0);
    sum_hi       = 32'(add32(a[63:32], add_hi, 1'b0));
    sum_hi_carry = 32'(add32(a[63:32], add_hi, 1'b1));
    sum          = {wide && sum_lo[32] ? sum_hi_carry : sum_hi, sum_lo[31:0]};

    // compares in the type's ordering
    below_lo = below32(a[31:0], b[31:0]);
    below_hi = below32(a[63:32], b[63:32]);
    eq_lo   = a[31:0] == b[31:0];
    eq_hi   = a[63:32] == b[63:32];
    zero_lo = a[31:0] == '0;
    zero_hi = a[63:32] == '0;
    same_lo = a[31:0] == c[31:0];
    same_hi = a[63:32] == c[63:32];
    less_lo = signed_cmp && !wide && a[31] != b[31] ? a[31] : below_lo;
    less_hi = signed_cmp && a[63] != b[63] ? a[63] : below_hi;

    if (wide) begin
      less  = {2{less_hi || (eq_hi && below_lo)}};
      equal = {2{eq_hi && eq_lo}};
      zero  = {2{zero_hi && zero_lo}};
      same  = {2{same_hi && same_lo}};
    end else begin
      less  = {less_hi, less_lo};
      equal = {eq_hi, eq_lo};
      zero  = {zero_hi, zero_lo};
      same  = {same_hi, same_lo};
    end

    for (int h = 0; h < 2; h++) begin
      logic [31:0] old_half, operand_half, sum_half;
      old_half     = a[32*h+:32];
      operand_half = b[32*h+:32];
      sum_half     = sum[32*h+:32];
      case (op)
        AMO_ADD:  result[32*h+:32] = sum_half;
        AMO_MIN:  result[32*h+:32] = less[h] ? old_half : operand_half;
        AMO_MAX:  result[32*h+:32] = less[h] || equal[h] ? operand_half : old_half;
        AMO_AND:  result[32*h+:32] = old_half & operand_half;
        AMO_OR:   result[32*h+:32] = old_half | operand_half;
        AMO_XOR:  result[32*h+:32] = old_half ^ operand_half;
        AMO_INC:  result[32*h+:32] = less[h] ? sum_half : '0;
        AMO_DEC:  result[32*h+:32] = zero[h] || !(less[h] || equal[h]) ? operand_half : sum_half;
        AMO_EXCH: result[32*h+:32] = operand_half;
        AMO_CAS:  result[32*h+:32] = same[h] ? operand_half : old_half;
        default:  result[32*h+:32] = old_half;
      endcase
    end
    return result;
  endfunction

  function automatic logic [CHUNK_BITS-1:0] bits_of(input logic [MASK_W-1:0] mask);
    for (int i = 0; i < MASK_W; i++) begin
      bits_of[8*i+:8] = {8{mask[i]}};
    end
  endfunction

  function automatic logic float_lanes_canonical(input logic [CHUNK_BITS-1:0] chunk,
                                                 input logic [MASK_W-1:0] mask);
    float_lanes_canonical = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      logic [31:0] lane;
      lane = chunk[32*l+:32];
      if (mask[4*l] && ((lane[30:23] == '0 && lane[22:0] != '0) ||
                        (lane[30:23] == '1 && lane[22:0] != '0 && lane != 32'h7FC0_0000))) begin
        float_lanes_canonical = 1'b0;
      end
    end
  endfunction

  // PIPELINE STATE
  // S holds the operation taken in the cycle before, W the registered result and
  // response, H the result written before W's.
  logic                  s_valid;
  logic                  s_float;
  logic [BUF_W-1:0]      s_entry;
  logic [MASK_W-1:0]     s_mask;
  logic [MASK_W-1:0]     s_float_mask;  // bytes taken from the F32 sum
  logic [CHUNK_BITS-1:0] s_old;
  logic [CHUNK_BITS-1:0] s_new;  // whole chunk after an integer operation
  logic                  s_reduce;
  logic [REQ_ID_W-1:0]   s_id;
  logic [TXN_TAG_W-1:0]  s_tag;
  logic                  s_acquire;
  bzm_pkg::scope_e       s_scope;

  logic                  w_valid;  // response not yet taken
  logic                  w_fresh;  // result written in this cycle
  logic                  w_held;  // a result is held for forwarding
  logic                  w_prev;  // written in the cycle before
  logic                  w_window;  // written since the offered operation's RAM read
  alu_write_t            w_wr;
  amo_rsp_t              w_rsp;

  logic                  h_held;
  logic                  h_prev;
  logic                  h_window;
  logic [BUF_W-1:0]      h_entry;
  logic [CHUNK_BITS-1:0] h_data;

  logic                  offer_waited;  // the offered operation was not taken in the cycle before

  // FORWARDING
  // old was read from the RAM in the cycle before the operation was first offered, so it
  // lacks every result written from that cycle on, and those still in flight. The
  // youngest such result of the same entry holds the whole chunk and replaces old. An
  // older result that is already in the RAM is never used, because its entry may have
  // been freed and filled with another chunk since.
  logic                  hit_s, hit_w, hit_h;
  logic                  recent_w, recent_h;
  logic                  stall_float;
  logic [CHUNK_BITS-1:0] old;
  logic                  take;
  logic                  w_free, s_free, s_move;

  assign hit_s    = s_valid && s_entry == i_op.entry;
  assign hit_w    = w_held && w_wr.entry == i_op.entry;
  assign hit_h    = h_held && h_entry == i_op.entry;
  assign recent_w = w_fresh || w_prev || (offer_waited && w_window);
  assign recent_h = h_prev || (offer_waited && h_window);

  // An F32 result is formed in the second stage, too late for the next operation's first.
  assign stall_float = hit_s && s_float;

  localparam int unsigned SOURCE_RAM = 0;
  localparam int unsigned SOURCE_S = 1;
  localparam int unsigned SOURCE_W = 2;
  localparam int unsigned SOURCE_H = 3;
  localparam int unsigned SOURCES = 4;

  logic [SOURCES-1:0]                 select;
  logic [SOURCES-1:0][CHUNK_BITS-1:0] source;

  assign select[SOURCE_S]   = hit_s;
  assign select[SOURCE_W]   = !hit_s && hit_w && recent_w;
  assign select[SOURCE_H]   = !hit_s && !hit_w && hit_h && recent_h;
  assign select[SOURCE_RAM] = !hit_s && !(hit_w && recent_w) && !(!hit_w && hit_h && recent_h);

  assign source[SOURCE_RAM] = i_op.old;
  assign source[SOURCE_S]   = s_new;
  assign source[SOURCE_W]   = w_wr.data;
  assign source[SOURCE_H]   = h_data;

  always_comb begin
    old = '0;
    for (int k = 0; k < SOURCES; k++) begin
      old = old | (select[k] ? source[k] : '0);
    end
  end

  // HANDSHAKES
  assign w_free  = !w_valid || i_rsp_ready;
  assign s_free  = !s_valid || w_free;
  assign s_move  = s_valid && w_free;
  assign o_ready = s_free && !stall_float;
  assign take    = i_valid && o_ready;

  // FIRST STAGE
  logic [CHUNK_BITS-1:0] int_result;
  logic [CHUNK_BITS-1:0] float_result;
  logic                  is_float;

  assign is_float = i_op.amo_type == TYPE_F32;

  // The result is formed for every source and selected last, because the select waits
  // for the entry compares while the operands are already there.
  always_comb begin
    int_result = '0;
    for (int k = 0; k < SOURCES; k++) begin
      logic [CHUNK_BITS-1:0] image;
      for (int p = 0; p < PAIRS; p++) begin
        image[64*p+:64] = pair_result(i_op.amo_op, i_op.amo_type, source[k][64*p+:64],
                                      i_op.operand[64*p+:64], i_op.cmp[64*p+:64]);
      end
      image      = (image & bits_of(i_op.mask)) | (source[k] & ~bits_of(i_op.mask));
      int_result = int_result | (select[k] ? image : '0);
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_fadd
    logic [SOURCES-1:0][31:0] lane_source;
    for (genvar k = 0; k < SOURCES; k++) begin : g_source
      assign lane_source[k] = source[k][32*l+:32];
    end
    bzm_amo_alu_fadd #(
        .SOURCES(SOURCES)
    ) u_fadd (
        .i_clk   (i_clk),
        .i_load  (take),
        .i_a     (lane_source),
        .i_select(select),
        .i_b     (i_op.operand[32*l+:32]),
        .o_sum   (float_result[32*l+:32])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_valid <= 1'b0;
    end else if (take) begin
      s_valid <= 1'b1;
    end else if (s_move) begin
      s_valid <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s_float      <= is_float;
      s_entry      <= i_op.entry;
      s_mask       <= i_op.mask;
      s_float_mask <= is_float ? i_op.mask : '0;
      s_old        <= old;
      s_new        <= int_result;
      s_reduce     <= i_op.reduce;
      s_id         <= i_op.id;
      s_tag        <= i_op.tag;
      s_acquire    <= i_op.acquire;
      s_scope      <= i_op.scope;
    end
  end

  // SECOND STAGE
  // The F32 sum is placed by a byte select of its own, each bit driving one byte, to
  // keep the select's fan-out low. The other bytes of an F32 operation are old in s_new.
  logic [CHUNK_BITS-1:0] s_image;

  assign s_image = (float_result & bits_of(s_float_mask)) | (s_new & ~bits_of(s_float_mask));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid      <= 1'b0;
      w_fresh      <= 1'b0;
      w_held       <= 1'b0;
      w_prev       <= 1'b0;
      w_window     <= 1'b0;
      h_held       <= 1'b0;
      h_prev       <= 1'b0;
      h_window     <= 1'b0;
      offer_waited <= 1'b0;
    end else begin
      offer_waited <= i_valid && !o_ready;
      if (s_move) begin
        w_valid  <= 1'b1;
        w_fresh  <= 1'b1;
        w_held   <= 1'b1;
        w_prev   <= 1'b0;
        w_window <= 1'b0;
        if (w_held) begin
          h_held   <= 1'b1;
          h_prev   <= w_fresh;
          h_window <= recent_w;
        end
      end else begin
        if (i_rsp_ready) begin
          w_valid <= 1'b0;
        end
        w_fresh  <= 1'b0;
        w_prev   <= w_fresh;
        w_window <= recent_w;
        h_prev   <= 1'b0;
        h_window <= recent_h;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s_move) begin
      w_wr.entry           <= s_entry;
      w_wr.mask            <= s_mask;
      w_wr.data            <= s_image;
      w_rsp.rsp.op         <= s_reduce ? bzm_pkg::RSP_WRITE_ACK : bzm_pkg::RSP_READ_DATA;
      w_rsp.rsp.id         <= s_id;
      w_rsp.rsp.tag        <= s_tag;
      w_rsp.rsp.data       <= s_reduce ? '0 : s_old & bits_of(s_mask);
      w_rsp.rsp.error      <= 1'b0;
      w_rsp.acquire        <= s_acquire;
      w_rsp.scope          <= s_scope;
      if (w_held) begin
        h_entry <= w_wr.entry;
        h_data  <= w_wr.data;
      end
    end
  end

  // OUTPUTS
  assign o_wr_valid  = w_fresh;
  assign o_wr        = w_wr;
  assign o_rsp_valid = w_valid;
  assign o_rsp       = w_rsp;

  // ASSERTIONS
  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(i_op))
  else $error("bzm_amo_alu: operation changed before it was taken");

  a_op_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_op.mask != '0 && i_op.amo_op <= AMO_CAS && i_op.amo_type <= TYPE_F32 &&
      (i_op.amo_type != TYPE_F32 || i_op.amo_op == AMO_ADD))
  else $error("bzm_amo_alu: malformed operation");

  a_select_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot(select))
  else $error("bzm_amo_alu: forwarding select is not one-hot");

  a_no_float_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> !(s_valid && s_float && s_entry == i_op.entry))
  else $error("bzm_amo_alu: F32 result forwarded before it was formed");

  // every F32 lane written is a normal number, a signed zero, an infinity or the canonical NaN
  a_float_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_move && s_float |-> float_lanes_canonical(s_image, s_mask))
  else $error("bzm_amo_alu: F32 result is subnormal or a non-canonical NaN");

  a_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(o_rsp))
  else $error("bzm_amo_alu: response changed before it was taken");

  a_write_with_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> o_rsp_valid)
  else $error("bzm_amo_alu: result written without its response");

  a_fresh_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fresh |-> w_held)
  else $error("bzm_amo_alu: written result not held for forwarding");

  a_no_valid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_wr_valid && !o_rsp_valid)
  else $error("bzm_amo_alu: a valid leaves reset high");

  c_forward_s :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && hit_s);
  c_forward_h :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) take && !hit_s && !hit_w && hit_h && recent_h);
  c_float_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && stall_float);

endmodule
