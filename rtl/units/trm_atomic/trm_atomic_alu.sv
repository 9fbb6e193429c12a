// Atomic integer unit

`include "trm_assert.svh"

module trm_atomic_alu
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
    input logic           [ WordW-1:0] compare_i,

    // Result two cycles later. A 32-bit operation returns the upper half of
    // the old word unchanged in new_o and zero in the upper half of fetched_o.
    output logic              out_valid_o,
    output logic [OpTagW-1:0] out_tag_o,
    output logic [ WordW-1:0] new_o,
    output logic [ WordW-1:0] fetched_o,

    output logic busy_o
);

  localparam int unsigned HalfW = WordW / 2;
  localparam int unsigned ChunkW = 16;
  localparam int unsigned Chunks = WordW / ChunkW;

  typedef enum logic [1:0] {
    SEL_SUM,
    SEL_BITWISE,
    SEL_MIN,
    SEL_MAX
  } select_e;

  function automatic logic is_integer_op(trm_aop_e op);
    return op inside {AOP_ADD, AOP_AND, AOP_OR, AOP_XOR, AOP_SWAP, AOP_CSWAP, AOP_MIN_S, AOP_MAX_S,
                      AOP_MIN_U, AOP_MAX_U, AOP_SIGNAL_SET, AOP_SIGNAL_ADD};
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: chunk sums, half-word compares and bitwise results
  // ---------------------------------------------------------------------------

  logic                 is_signed;
  logic                 is_equal;
  logic                 flip_low_sign;
  logic    [ HalfW-1:0] operand_low_key;
  logic    [ HalfW-1:0] old_low_key;
  logic    [ HalfW-1:0] operand_high_key;
  logic    [ HalfW-1:0] old_high_key;
  logic    [ WordW-1:0] chunk_sum;
  logic    [Chunks-1:0] chunk_generate;
  logic    [Chunks-1:0] chunk_propagate;
  select_e              select_d;
  logic    [ WordW-1:0] bitwise_d;

  logic                 s1_valid_q;
  logic    [OpTagW-1:0] s1_tag_q;
  logic                 s1_wide_q;
  select_e              s1_select_q;
  logic    [ WordW-1:0] s1_old_q;
  logic    [ WordW-1:0] s1_operand_q;
  logic    [ WordW-1:0] s1_bitwise_q;
  logic    [ WordW-1:0] s1_chunk_sum_q;
  logic    [Chunks-1:0] s1_generate_q;
  logic    [Chunks-1:0] s1_propagate_q;
  logic                 s1_low_less_q;
  logic                 s1_high_less_q;
  logic                 s1_high_equal_q;

  assign is_signed = (in_op_i.op == AOP_MIN_S) || (in_op_i.op == AOP_MAX_S);

  // Compare the operand with the old value by halves. Inverting a sign bit
  // turns a signed compare into an unsigned one. The low half carries the
  // sign only in a 32-bit operation.
  assign flip_low_sign = is_signed && !in_op_i.wide;
  assign operand_low_key = {operand_i[HalfW-1] ^ flip_low_sign, operand_i[HalfW-2:0]};
  assign old_low_key = {old_i[HalfW-1] ^ flip_low_sign, old_i[HalfW-2:0]};
  assign operand_high_key = {operand_i[WordW-1] ^ is_signed, operand_i[WordW-2:HalfW]};
  assign old_high_key = {old_i[WordW-1] ^ is_signed, old_i[WordW-2:HalfW]};

  // Add each chunk alone. A chunk passes a carry on when every bit pair differs.
  for (genvar c = 0; c < Chunks; c++) begin : g_chunk
    logic [ChunkW-1:0] old_chunk;
    logic [ChunkW-1:0] operand_chunk;
    assign old_chunk = old_i[c*ChunkW+:ChunkW];
    assign operand_chunk = operand_i[c*ChunkW+:ChunkW];
    assign {chunk_generate[c], chunk_sum[c*ChunkW+:ChunkW]} = {1'b0, old_chunk} +
        {1'b0, operand_chunk};
    assign chunk_propagate[c] = &(old_chunk ^ operand_chunk);
  end

  // Compare-swap needs only equality, which fits here at full width
  assign is_equal = in_op_i.wide ? (old_i == compare_i) :
                                   (old_i[HalfW-1:0] == compare_i[HalfW-1:0]);

  // Pick the result of operations that need no carry or ordering
  always_comb begin
    select_d  = SEL_BITWISE;
    bitwise_d = old_i;
    case (in_op_i.op)
      AOP_ADD, AOP_SIGNAL_ADD: select_d = SEL_SUM;
      AOP_AND: bitwise_d = old_i & operand_i;
      AOP_OR: bitwise_d = old_i | operand_i;
      AOP_XOR: bitwise_d = old_i ^ operand_i;
      AOP_SWAP, AOP_SIGNAL_SET: bitwise_d = operand_i;
      AOP_CSWAP: bitwise_d = is_equal ? operand_i : old_i;
      AOP_MIN_S, AOP_MIN_U: select_d = SEL_MIN;
      AOP_MAX_S, AOP_MAX_U: select_d = SEL_MAX;
      default: ;
    endcase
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
      s1_tag_q        <= in_tag_i;
      s1_wide_q       <= in_op_i.wide;
      s1_select_q     <= select_d;
      s1_old_q        <= old_i;
      s1_operand_q    <= operand_i;
      s1_bitwise_q    <= bitwise_d;
      s1_chunk_sum_q  <= chunk_sum;
      s1_generate_q   <= chunk_generate;
      s1_propagate_q  <= chunk_propagate;
      s1_low_less_q   <= (operand_low_key < old_low_key);
      s1_high_less_q  <= (operand_high_key < old_high_key);
      s1_high_equal_q <= (operand_i[WordW-1:HalfW] == old_i[WordW-1:HalfW]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: chunk carries, min and max, result select
  // ---------------------------------------------------------------------------

  logic [Chunks-1:0] chunk_carry;
  logic [ WordW-1:0] sum;
  logic              operand_less;
  logic [ WordW-1:0] result;
  logic [ WordW-1:0] new_d;
  logic [ WordW-1:0] fetched_d;

  logic              out_valid_q;
  logic [OpTagW-1:0] out_tag_q;
  logic [ WordW-1:0] new_q;
  logic [ WordW-1:0] fetched_q;

  // Carry into each chunk, then add it
  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int unsigned c = 0; c < Chunks; c++) begin
      chunk_carry[c] = carry;
      carry = s1_generate_q[c] || (s1_propagate_q[c] && carry);
    end
  end

  for (genvar c = 0; c < Chunks; c++) begin : g_carry
    assign sum[c*ChunkW+:ChunkW] = s1_chunk_sum_q[c*ChunkW+:ChunkW] + ChunkW'(chunk_carry[c]);
  end

  // Combine the half compares
  assign operand_less = s1_wide_q ? (s1_high_less_q || (s1_high_equal_q && s1_low_less_q)) :
                                    s1_low_less_q;

  always_comb begin
    case (s1_select_q)
      SEL_SUM: result = sum;
      SEL_MIN: result = operand_less ? s1_operand_q : s1_old_q;
      SEL_MAX: result = operand_less ? s1_old_q : s1_operand_q;
      default: result = s1_bitwise_q;
    endcase
  end

  // Keep the upper half of the word in a 32-bit operation
  assign new_d = {s1_wide_q ? result[WordW-1:HalfW] : s1_old_q[WordW-1:HalfW], result[HalfW-1:0]};
  assign fetched_d = {s1_wide_q ? s1_old_q[WordW-1:HalfW] : '0, s1_old_q[HalfW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      out_tag_q <= s1_tag_q;
      new_q     <= new_d;
      fetched_q <= fetched_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_tag_o = out_tag_q;
  assign new_o = new_q;
  assign fetched_o = fetched_q;
  assign busy_o = s1_valid_q || out_valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  // The floating-point add and unknown codes belong to other paths
  `TRM_ASSERT(integer_op, in_valid_i |-> is_integer_op(in_op_i.op))
  `TRM_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `TRM_ASSERT(in_op_known, in_valid_i |-> !$isunknown({in_tag_i, in_op_i}))
  `TRM_ASSERT(in_data_known, in_valid_i |-> !$isunknown({old_i, operand_i, compare_i}))
  `TRM_ASSERT(two_cycles, in_valid_i |=> s1_valid_q ##1 out_valid_o)
  `TRM_ASSERT(out_known, out_valid_o |-> !$isunknown({out_tag_o, new_o, fetched_o}))

endmodule
