// Atomic floating-point adder

`include "trm_assert.svh"

module trm_atomic_fpadd
  import trm_pkg::*;
#(
    parameter  int unsigned OpTagW = 8,
    localparam int unsigned WordW  = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation, with the old word as read from the line or forwarded
    input logic                        in_valid_i,
    input logic           [OpTagW-1:0] in_tag_i,
    input trm_atomic_op_t              in_op_i,
    input logic           [ WordW-1:0] old_i,
    input logic           [ WordW-1:0] operand_i,

    // Result six cycles later. A binary32 add returns the upper half of the
    // old word unchanged in new_o and zero in the upper half of fetched_o.
    output logic              out_valid_o,
    output logic [OpTagW-1:0] out_tag_o,
    output logic [ WordW-1:0] new_o,
    output logic [ WordW-1:0] fetched_o,

    output logic busy_o
);

  localparam int unsigned Stages = 6;
  localparam int unsigned HalfW = WordW / 2;

  // Both formats use the binary64 layout inside, with a binary32 fraction
  // placed at the top of the binary64 fraction
  localparam int unsigned ExpW = 11;
  localparam int unsigned FracW = 52;
  localparam int unsigned Exp32W = 8;
  localparam int unsigned Frac32W = 23;
  localparam int unsigned Frac32Pad = FracW - Frac32W;
  localparam int unsigned SigW = FracW + 1;
  localparam int unsigned ExtraW = 3;
  localparam int unsigned AlignW = SigW + ExtraW;
  localparam int unsigned SumW = AlignW + 1;
  localparam int unsigned SumLowW = (SumW + 1) / 2;
  localparam int unsigned SumHighW = SumW - SumLowW;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned PackedW = WordW - 1;
  localparam int unsigned IncChunks = 3;
  localparam int unsigned IncChunkW = PackedW / IncChunks;
  localparam int unsigned LzcLevels = 6;
  localparam int unsigned LzcW = 2 ** LzcLevels;

  // Rounding positions in the normalized significand
  localparam int unsigned Lsb64 = ExtraW;
  localparam int unsigned Lsb32 = ExtraW + Frac32Pad;
  localparam int unsigned Hidden = AlignW - 1;

  localparam logic [ExpW-1:0] ExpMax64 = '1;
  localparam logic [ExpW-1:0] ExpMax32 = ExpW'({Exp32W{1'b1}});
  localparam logic [ShiftW-1:0] ShiftMax = '1;
  localparam logic [WordW-1:0] QuietNan64 = 64'h7FF8_0000_0000_0000;
  localparam logic [HalfW-1:0] QuietNan32 = 32'h7FC0_0000;

  typedef struct packed {
    logic             sign;
    logic [ExpW-1:0]  exp;
    logic [FracW-1:0] frac;
  } float_t;

  // State that passes every stage unchanged
  typedef struct packed {
    logic [OpTagW-1:0] tag;
    logic              wide;
    logic [WordW-1:0]  old;
    logic              special;
    logic              nan;
  } context_t;

  function automatic float_t unpack(logic [WordW-1:0] word, logic wide);
    float_t value;
    if (wide) begin
      value = word;
    end else begin
      value.sign = word[HalfW-1];
      value.exp  = ExpW'(word[HalfW-2-:Exp32W]);
      value.frac = {word[Frac32W-1:0], Frac32Pad'(0)};
    end
    return value;
  endfunction

  // A subnormal has the exponent of the smallest normal number
  function automatic logic [ExpW-1:0] effective_exp(logic [ExpW-1:0] exp);
    return {exp[ExpW-1:1], exp[0] || (exp == '0)};
  endfunction

  // Limit both exponent differences, then take the one that is not negative
  function automatic logic [ShiftW-1:0] align_shift(logic [ExpW-1:0] exp_a, logic [ExpW-1:0] exp_b);
    logic [ExpW:0] diff_ab;
    logic [ExpW-1:0] diff_ba;
    logic [ShiftW-1:0] shift_ab;
    logic [ShiftW-1:0] shift_ba;
    diff_ab  = {1'b0, effective_exp(exp_a)} - {1'b0, effective_exp(exp_b)};
    diff_ba  = effective_exp(exp_b) - effective_exp(exp_a);
    shift_ab = (diff_ab[ExpW-1:0] > ExpW'(ShiftMax)) ? ShiftMax : diff_ab[ShiftW-1:0];
    shift_ba = (diff_ba > ExpW'(ShiftMax)) ? ShiftMax : diff_ba[ShiftW-1:0];
    return diff_ab[ExpW] ? shift_ba : shift_ab;
  endfunction

  // Compare two halves in a tree of greater and equal flags. Synthesis mapped
  // the comparison operator as a ripple chain, which the forwarded old word
  // reaches too late.
  function automatic logic [1:0] compare_half(logic [HalfW-1:0] first, logic [HalfW-1:0] second);
    logic [HalfW-1:0] greater;
    logic [HalfW-1:0] equal;
    greater = first & ~second;
    equal   = ~(first ^ second);
    for (int unsigned span = 1; span < HalfW; span *= 2) begin
      for (int unsigned bit_index = 0; bit_index + span < HalfW; bit_index += 2 * span) begin
        greater[bit_index] = greater[bit_index+span] ||
            (equal[bit_index+span] && greater[bit_index]);
        equal[bit_index] = equal[bit_index+span] && equal[bit_index];
      end
    end
    return {greater[0], equal[0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: unpack, classify and compare magnitudes
  // ---------------------------------------------------------------------------

  float_t                a;
  float_t                b;
  logic     [  ExpW-1:0] exp_max;
  logic                  a_top;
  logic                  b_top;
  logic                  a_nan;
  logic                  b_nan;
  logic                  a_inf;
  logic                  b_inf;
  logic                  low_larger;
  logic                  high_larger;
  logic                  high_equal;
  logic     [ShiftW-1:0] shift64;
  logic     [ShiftW-1:0] shift32;
  context_t              context_d;

  logic                  s1_valid_q;
  context_t              s1_context_q;
  float_t                s1_a_q;
  float_t                s1_b_q;
  logic                  s1_b_larger_q;
  logic     [ShiftW-1:0] s1_shift_q;

  assign a = unpack(old_i, in_op_i.wide);
  assign b = unpack(operand_i, in_op_i.wide);
  assign exp_max = in_op_i.wide ? ExpMax64 : ExpMax32;

  // Classify the operands
  assign a_top = (a.exp == exp_max);
  assign b_top = (b.exp == exp_max);
  assign a_nan = a_top && (a.frac != '0);
  assign b_nan = b_top && (b.frac != '0);
  assign a_inf = a_top && (a.frac == '0);
  assign b_inf = b_top && (b.frac == '0);

  // Order by magnitude, with a taken as larger when equal. Both layouts are
  // compared on the raw words and the format picks at the end, because the
  // format bit fans out to every unpacking multiplexer.
  assign low_larger = compare_half({1'b0, operand_i[HalfW-2:0]}, {1'b0, old_i[HalfW-2:0]}) == 2'b10;
  assign {high_larger, high_equal} = compare_half(
      operand_i[WordW-2:HalfW-1], old_i[WordW-2:HalfW-1]
  );

  // Find the alignment shift of both formats from the exponents alone
  assign shift64 = align_shift(old_i[WordW-2-:ExpW], operand_i[WordW-2-:ExpW]);
  assign shift32 = align_shift(ExpW'(old_i[HalfW-2-:Exp32W]), ExpW'(operand_i[HalfW-2-:Exp32W]));

  // Infinities of opposite signs make a NaN like any NaN operand does
  always_comb begin
    context_d.tag = in_tag_i;
    context_d.wide = in_op_i.wide;
    context_d.old = old_i;
    context_d.nan = a_nan || b_nan || (a_inf && b_inf && (a.sign != b.sign));
    context_d.special = a_top || b_top;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_context_q  <= context_d;
      s1_a_q        <= a;
      s1_b_q        <= b;
      s1_b_larger_q <= in_op_i.wide ? (high_larger || (high_equal && low_larger)) : low_larger;
      s1_shift_q    <= in_op_i.wide ? shift64 : shift32;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: swap and align the smaller significand
  // ---------------------------------------------------------------------------

  float_t                  larger;
  float_t                  smaller;
  logic     [  AlignW-1:0] smaller_extended;
  logic     [2*AlignW-1:0] smaller_shifted;
  logic     [  AlignW-1:0] aligned;

  logic                    s2_valid_q;
  context_t                s2_context_q;
  logic                    s2_sign_q;
  logic                    s2_subtract_q;
  logic     [    ExpW-1:0] s2_exp_q;
  logic     [    SigW-1:0] s2_larger_q;
  logic     [    SumW-1:0] s2_addend_q;

  assign larger = s1_b_larger_q ? s1_b_q : s1_a_q;
  assign smaller = s1_b_larger_q ? s1_a_q : s1_b_q;

  // Shift right and fold every bit shifted past the round bit into sticky
  assign smaller_extended = {smaller.exp != '0, smaller.frac, ExtraW'(0)};
  assign smaller_shifted = {smaller_extended, AlignW'(0)} >> s1_shift_q;
  assign aligned = {
    smaller_shifted[2*AlignW-1:AlignW+1],
    smaller_shifted[AlignW] || (smaller_shifted[AlignW-1:0] != '0)
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_context_q  <= s1_context_q;
      s2_sign_q     <= larger.sign;
      s2_subtract_q <= larger.sign ^ smaller.sign;
      s2_exp_q      <= effective_exp(larger.exp);
      s2_larger_q   <= {larger.exp != '0, larger.frac};
      s2_addend_q   <= {1'b0, aligned} ^ {SumW{larger.sign ^ smaller.sign}};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: add the low half and both sums of the high half
  // ---------------------------------------------------------------------------

  logic     [    SumW-1:0] larger_extended;
  logic     [ SumLowW-1:0] low_sum;
  logic                    low_carry;
  logic     [SumHighW-1:0] high_sum;
  logic     [SumHighW-1:0] high_sum_carried;

  logic                    s3_valid_q;
  context_t                s3_context_q;
  logic                    s3_sign_q;
  logic                    s3_zero_sign_q;
  logic     [    ExpW-1:0] s3_exp_q;
  logic     [    ExpW-1:0] s3_exp_limit_q;
  logic     [ SumLowW-1:0] s3_low_q;
  logic                    s3_low_carry_q;
  logic     [SumHighW-1:0] s3_high_q;
  logic     [SumHighW-1:0] s3_high_carried_q;

  // Register the carry out of the low half and pick the high half in the next
  // stage, so that no carry chain here spans more than half the sum. Synthesis
  // folded a carry select across the whole width back into one ripple chain
  // inside the unit. The larger magnitude comes first, so a difference is
  // never negative.
  assign larger_extended = {1'b0, s2_larger_q, ExtraW'(0)};

  // Add the low half, with a carry in of one for a difference
  assign {low_carry, low_sum} = {1'b0, larger_extended[SumLowW-1:0]} +
      {1'b0, s2_addend_q[SumLowW-1:0]} + (SumLowW + 1)'(s2_subtract_q);

  // Add the high half for both carries in
  assign high_sum = larger_extended[SumW-1:SumLowW] + s2_addend_q[SumW-1:SumLowW];
  assign high_sum_carried = larger_extended[SumW-1:SumLowW] + s2_addend_q[SumW-1:SumLowW] +
      SumHighW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  // An exact zero is negative only when both operands are
  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_context_q      <= s2_context_q;
      s3_sign_q         <= s2_sign_q;
      s3_zero_sign_q    <= s2_sign_q && !s2_subtract_q;
      s3_exp_q          <= s2_exp_q;
      s3_exp_limit_q    <= s2_exp_q - ExpW'(1);
      s3_low_q          <= low_sum;
      s3_low_carry_q    <= low_carry;
      s3_high_q         <= high_sum;
      s3_high_carried_q <= high_sum_carried;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: pick the high half, count leading zeros and limit the shift at
  // the smallest exponent
  // ---------------------------------------------------------------------------

  logic     [     SumW-1:0] sum;
  logic     [LzcLevels-1:0] leading_zeros;
  logic                     lzc_zero;
  logic                     sum_zero;
  logic     [   ShiftW-1:0] left_shift;

  logic                     s4_valid_q;
  context_t                 s4_context_q;
  logic                     s4_sign_q;
  logic     [     ExpW-1:0] s4_exp_q;
  logic     [     SumW-1:0] s4_sum_q;
  logic     [   ShiftW-1:0] s4_left_q;

  // Select the high half by the carry out of the low half
  assign sum = {s3_low_carry_q ? s3_high_carried_q : s3_high_q, s3_low_q};

  // Pad with ones so that the count stops below the sum
  trm_atomic_fpadd_lzc #(
      .Levels(LzcLevels)
  ) u_lzc (
      .value_i({sum[AlignW-1:0], {(LzcW - AlignW) {1'b1}}}),
      .count_o(leading_zeros),
      .zero_o (lzc_zero)
  );

  assign sum_zero = (sum == '0);

  // Stop at the smallest exponent, which leaves a subnormal result
  assign left_shift = (ExpW'(leading_zeros) > s3_exp_limit_q) ? s3_exp_limit_q[ShiftW-1:0] :
      leading_zeros;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_context_q <= s3_context_q;
      s4_sign_q <= sum_zero ? s3_zero_sign_q : s3_sign_q;
      s4_exp_q <= s3_exp_q;
      s4_sum_q <= sum;
      s4_left_q <= left_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: normalize
  // ---------------------------------------------------------------------------

  logic                   carry_out;
  logic     [ AlignW-1:0] normalized;
  logic     [   ExpW-1:0] exp_up;
  logic     [   ExpW-1:0] exp_down;
  logic     [   ExpW-1:0] exp_field;
  logic     [   ExpW-1:0] result_exp_max;
  logic     [PackedW-1:0] unrounded;
  logic                   lsb;
  logic                   round_bit;
  logic                   sticky;

  logic                   s5_valid_q;
  context_t               s5_context_q;
  logic                   s5_sign_q;
  logic                   s5_overflow_q;
  logic                   s5_round_up_q;
  logic     [PackedW-1:0] s5_unrounded_q;

  // A carry out shifts right by one, keeping the dropped bit as sticky
  assign carry_out = s4_sum_q[SumW-1];
  assign normalized = carry_out ? {s4_sum_q[SumW-1:2], s4_sum_q[1] || s4_sum_q[0]} :
      (s4_sum_q[AlignW-1:0] << s4_left_q);
  assign exp_up = s4_exp_q + ExpW'(1);
  assign exp_down = s4_exp_q - ExpW'(s4_left_q);
  assign result_exp_max = s4_context_q.wide ? ExpMax64 : ExpMax32;

  // A result without its hidden bit is subnormal and takes exponent field 0
  assign exp_field = carry_out ? exp_up : (normalized[Hidden] ? exp_down : '0);

  // Pack in the format and take the bits below its last fraction bit
  always_comb begin
    if (s4_context_q.wide) begin
      lsb       = normalized[Lsb64];
      round_bit = normalized[Lsb64-1];
      sticky    = (normalized[Lsb64-2:0] != '0);
      unrounded = {exp_field, normalized[Hidden-1:Lsb64]};
    end else begin
      lsb       = normalized[Lsb32];
      round_bit = normalized[Lsb32-1];
      sticky    = (normalized[Lsb32-2:0] != '0);
      unrounded = PackedW'({exp_field[Exp32W-1:0], normalized[Hidden-1:Lsb32]});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  // Round up past half, or at exactly half to an even result
  always_ff @(posedge clk_i) begin
    if (s4_valid_q) begin
      s5_context_q   <= s4_context_q;
      s5_sign_q      <= s4_sign_q;
      s5_overflow_q  <= carry_out && (exp_up == result_exp_max);
      s5_round_up_q  <= round_bit && (lsb || sticky);
      s5_unrounded_q <= unrounded;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: round and pack
  // ---------------------------------------------------------------------------

  logic [IncChunkW-1:0] chunk_plus_one[IncChunks];
  logic [IncChunks-1:0] chunk_full;
  logic [  PackedW-1:0] rounded;
  logic [    WordW-1:0] result64;
  logic [    HalfW-1:0] result32;
  logic [    WordW-1:0] new_d;
  logic [    WordW-1:0] fetched_d;

  logic                 out_valid_q;
  logic [   OpTagW-1:0] out_tag_q;
  logic [    WordW-1:0] new_q;
  logic [    WordW-1:0] fetched_q;

  // Increment in chunks, each ready for a carry in. A carry out of the
  // fraction steps the exponent, up to infinity.
  for (genvar c = 0; c < IncChunks; c++) begin : g_round_chunk
    assign chunk_plus_one[c] = s5_unrounded_q[c*IncChunkW+:IncChunkW] + IncChunkW'(1);
    assign chunk_full[c] = &s5_unrounded_q[c*IncChunkW+:IncChunkW];
  end

  always_comb begin
    logic carry;
    carry = s5_round_up_q;
    for (int unsigned c = 0; c < IncChunks; c++) begin
      rounded[c*IncChunkW+:IncChunkW] = carry ? chunk_plus_one[c] :
          s5_unrounded_q[c*IncChunkW+:IncChunkW];
      carry = carry && chunk_full[c];
    end
  end

  // An infinite operand always orders as the larger one, so its sign is
  // already the sign of the result
  always_comb begin
    if (s5_context_q.nan) begin
      result64 = QuietNan64;
      result32 = QuietNan32;
    end else if (s5_context_q.special || s5_overflow_q) begin
      result64 = {s5_sign_q, ExpMax64, FracW'(0)};
      result32 = {s5_sign_q, ExpMax32[Exp32W-1:0], Frac32W'(0)};
    end else begin
      result64 = {s5_sign_q, rounded};
      result32 = {s5_sign_q, rounded[HalfW-2:0]};
    end
  end

  // Keep the upper half of the word in a binary32 add
  always_comb begin
    if (s5_context_q.wide) begin
      new_d     = result64;
      fetched_d = s5_context_q.old;
    end else begin
      new_d     = {s5_context_q.old[WordW-1:HalfW], result32};
      fetched_d = {HalfW'(0), s5_context_q.old[HalfW-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      out_tag_q <= s5_context_q.tag;
      new_q     <= new_d;
      fetched_q <= fetched_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_tag_o = out_tag_q;
  assign new_o = new_q;
  assign fetched_o = fetched_q;
  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || s5_valid_q || out_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  `TRM_ASSERT(fadd_op, in_valid_i |-> (in_op_i.op == AOP_FADD))
  `TRM_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `TRM_ASSERT(in_known, in_valid_i |-> !$isunknown({in_tag_i, in_op_i, old_i, operand_i}))
  `TRM_ASSERT(six_cycles, in_valid_i |-> ##Stages out_valid_o)
  `TRM_ASSERT(out_known, out_valid_o |-> !$isunknown({out_tag_o, new_o, fetched_o}))

  // Invariants of the datapath
  `TRM_ASSERT(
      difference_not_negative,
      s2_valid_q && s2_subtract_q |-> ({s2_larger_q, ExtraW'(0)} >= ~s2_addend_q[AlignW-1:0]))
  `TRM_ASSERT(high_sums_one_apart, s3_valid_q |-> (s3_high_carried_q == s3_high_q + SumHighW'(1)))
  `TRM_ASSERT(lzc_padded, s3_valid_q |-> !lzc_zero)
  `TRM_ASSERT(left_shift_keeps_bits,
              s4_valid_q && !carry_out |-> ((normalized >> s4_left_q) == s4_sum_q[AlignW-1:0]))
  `TRM_ASSERT(narrow_exp_range,
              s4_valid_q && !s4_context_q.wide && !s4_context_q.special |-> (exp_field <= ExpMax32))

endmodule
