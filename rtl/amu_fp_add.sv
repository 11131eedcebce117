// Three-stage FP32 and BF16 adder with round to nearest even.
module amu_fp_add
  import amu_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        valid_i,
    input  logic        bf16_i,
    input  logic [31:0] old_i,
    input  logic [31:0] operand_i,
    output logic        valid_o,
    output logic [31:0] sum_o
);

  `include "amu_assert.svh"

  // FORMATS
  // A BF16 value is the upper half of an FP32 value, so both formats share
  // one datapath and differ only in where the sum is rounded.
  localparam int unsigned FLOAT_W = 32;
  localparam int unsigned BFLOAT_W = 16;
  localparam int unsigned EXPONENT_W = 8;
  localparam int unsigned FRACTION_W = 23;
  localparam int unsigned BFLOAT_FRACTION_W = 7;
  localparam int unsigned SIGNIFICAND_W = FRACTION_W + 1;
  localparam int unsigned BFLOAT_LSB = FRACTION_W - BFLOAT_FRACTION_W;
  localparam int unsigned MAGNITUDE_W = FLOAT_W - 1;

  // Alignment keeps a guard and a round bit below the significand and ORs
  // every bit shifted past them into the sticky bit.
  localparam int unsigned ALIGN_W = SIGNIFICAND_W + 2;
  localparam int unsigned FAR_W = ALIGN_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned NEAR_W = SIGNIFICAND_W + 1;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned COUNT_PAD_W = 2 ** COUNT_W;

  localparam logic [EXPONENT_W-1:0] EXPONENT_MAX = '1;
  localparam logic [EXPONENT_W-1:0] EXPONENT_TOP = EXPONENT_MAX - 1;
  localparam logic [FLOAT_W-1:0] CANONICAL_NAN = 32'h7FC0_0000;

  typedef logic [EXPONENT_W-1:0] exponent_t;
  typedef logic [SIGNIFICAND_W-1:0] significand_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic         sign;
    exponent_t    exponent;     // 1 for a subnormal
    significand_t significand;  // hidden bit included
    logic         nan;
    logic         infinity;
  } unpacked_t;

  // Stage 1 to stage 2: operands ordered by exponent
  typedef struct packed {
    logic               bf16;
    logic               nan;
    logic               infinity;
    logic               infinity_sign;
    logic               big_sign;
    logic               small_sign;
    exponent_t          big_exponent;
    significand_t       big_significand;
    significand_t       small_significand;
    logic [SHIFT_W-1:0] shift;              // exponent difference, saturated
  } align_t;

  // Stage 2 to stage 3: far sum and near difference
  typedef struct packed {
    logic              bf16;
    logic              nan;
    logic              infinity;
    logic              infinity_sign;
    logic              big_sign;
    logic              near_sign;
    logic              near_path;        // effective subtract, exponents at most 1 apart
    logic              near_equal;       // exponents equal
    exponent_t         big_exponent;
    logic [FAR_W-1:0]  far_sum;
    logic              far_sticky;
    logic [NEAR_W-1:0] near_difference;
  } sum_t;

  function automatic unpacked_t unpack(logic [FLOAT_W-1:0] value);
    unpacked_t                  result;
    logic                       exponent_zero;
    logic                       exponent_max;
    logic                       fraction_zero;
    exponent_t                  exponent;
    logic      [FRACTION_W-1:0] fraction;
    exponent = value[FLOAT_W-2-:EXPONENT_W];
    fraction = value[FRACTION_W-1:0];
    exponent_zero = (exponent == '0);
    exponent_max = (exponent == EXPONENT_MAX);
    fraction_zero = (fraction == '0);
    result.sign = value[FLOAT_W-1];
    result.exponent = exponent | EXPONENT_W'(exponent_zero);
    result.significand = {!exponent_zero, fraction};
    result.nan = exponent_max && !fraction_zero;
    result.infinity = exponent_max && fraction_zero;
    return result;
  endfunction

  // Leading zeros as a tree of group counts. The value sits at the top of a
  // padded word whose low bits are ones, so the count saturates at NEAR_W.
  function automatic count_t leading_zeros(logic [NEAR_W-1:0] value);
    logic [COUNT_PAD_W-1:0]              padded;
    logic [COUNT_PAD_W-1:0]              group_zero;
    logic [COUNT_PAD_W-1:0][COUNT_W-1:0] group_count;
    padded = {value, {(COUNT_PAD_W - NEAR_W) {1'b1}}};
    for (int bit_index = 0; bit_index < COUNT_PAD_W; bit_index++) begin
      group_zero[bit_index]  = !padded[bit_index];
      group_count[bit_index] = '0;
    end
    for (int level = 0; level < COUNT_W; level++) begin
      for (int group = 0; group < (COUNT_PAD_W >> (level + 1)); group++) begin
        logic   high_zero;
        logic   low_zero;
        count_t high_count;
        count_t low_count;
        high_zero = group_zero[2*group+1];
        low_zero = group_zero[2*group];
        high_count = group_count[2*group+1];
        low_count = group_count[2*group];
        group_zero[group] = high_zero && low_zero;
        group_count[group] = high_zero ? (low_count | (count_t'(1) << level)) : high_count;
      end
    end
    return group_count[0];
  endfunction

  // STAGE 1: UNPACK, EXPONENT DIFFERENCE, SWAP
  logic      [ FLOAT_W-1:0] old_word;
  logic      [ FLOAT_W-1:0] operand_word;
  unpacked_t                old_value;
  unpacked_t                operand_value;
  logic      [EXPONENT_W:0] old_minus_operand;
  exponent_t                operand_minus_old;
  logic                     operand_bigger;
  exponent_t                difference;
  logic                     nan_in;
  logic                     infinity_in;
  align_t                   align_d;
  align_t                   align_q;
  logic                     align_valid_q;

  assign old_word = bf16_i ? {old_i[BFLOAT_W-1:0], BFLOAT_W'(0)} : old_i;
  assign operand_word = bf16_i ? {operand_i[BFLOAT_W-1:0], BFLOAT_W'(0)} : operand_i;
  assign old_value = unpack(old_word);
  assign operand_value = unpack(operand_word);

  assign old_minus_operand = {1'b0, old_value.exponent} - {1'b0, operand_value.exponent};
  assign operand_minus_old = operand_value.exponent - old_value.exponent;
  assign operand_bigger = old_minus_operand[EXPONENT_W];
  assign difference = operand_bigger ? operand_minus_old : old_minus_operand[EXPONENT_W-1:0];

  // Any NaN, or infinities of opposite sign
  assign nan_in = old_value.nan || operand_value.nan
      || (old_value.infinity && operand_value.infinity && (old_value.sign != operand_value.sign));
  assign infinity_in = old_value.infinity || operand_value.infinity;

  always_comb begin
    align_d.bf16 = bf16_i;
    align_d.nan = nan_in;
    align_d.infinity = infinity_in;
    align_d.infinity_sign = old_value.infinity ? old_value.sign : operand_value.sign;
    align_d.big_sign = operand_bigger ? operand_value.sign : old_value.sign;
    align_d.small_sign = operand_bigger ? old_value.sign : operand_value.sign;
    align_d.big_exponent = operand_bigger ? operand_value.exponent : old_value.exponent;
    align_d.big_significand = operand_bigger ? operand_value.significand : old_value.significand;
    align_d.small_significand = operand_bigger ? old_value.significand : operand_value.significand;
    align_d.shift = (difference >= EXPONENT_W'(2 ** SHIFT_W - 1)) ? '1 : difference[SHIFT_W-1:0];
  end

  // RANK 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      align_valid_q <= 1'b0;
    end else begin
      align_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      align_q <= align_d;
    end
  end

  // STAGE 2: ALIGNMENT SHIFT AND ADD
  logic               subtract;
  logic [ALIGN_W-1:0] small_wide;
  logic [ALIGN_W-1:0] small_aligned;
  logic [ALIGN_W-1:0] shifted_out_mask;
  logic               far_sticky;
  logic               far_carry_in;
  logic [  FAR_W-1:0] far_sum;
  logic [ NEAR_W-1:0] near_big;
  logic [ NEAR_W-1:0] near_small;
  logic [   NEAR_W:0] near_forward;
  logic [ NEAR_W-1:0] near_reverse;
  logic               near_negative;
  logic               near_equal;
  sum_t               sum_d;
  sum_t               sum_q;
  logic               sum_valid_q;

  assign subtract = align_q.big_sign != align_q.small_sign;

  // Far path: the sticky bit enters as the carry, so a subtract borrows
  // from it without a separate sticky column in the adder.
  assign small_wide = {align_q.small_significand, 2'b00};
  assign small_aligned = small_wide >> align_q.shift;
  assign shifted_out_mask = ~({ALIGN_W{1'b1}} << align_q.shift);
  assign far_sticky = |(small_wide & shifted_out_mask);
  assign far_carry_in = subtract && !far_sticky;
  assign far_sum = {1'b0, align_q.big_significand, 2'b00}
      + ({1'b0, small_aligned} ^ {FAR_W{subtract}})
      + FAR_W'(far_carry_in);

  // Near path: exact difference with one bit below the significand. With
  // equal exponents either operand may be the larger, so both orders are
  // formed and the positive one kept.
  assign near_equal = (align_q.shift == '0);
  assign near_big = {align_q.big_significand, 1'b0};
  assign near_small = near_equal ? {align_q.small_significand, 1'b0}
      : {1'b0, align_q.small_significand};
  assign near_forward = {1'b0, near_big} - {1'b0, near_small};
  assign near_reverse = {align_q.small_significand, 1'b0} - near_big;
  assign near_negative = near_forward[NEAR_W];

  always_comb begin
    sum_d.bf16            = align_q.bf16;
    sum_d.nan             = align_q.nan;
    sum_d.infinity        = align_q.infinity;
    sum_d.infinity_sign   = align_q.infinity_sign;
    sum_d.big_sign        = align_q.big_sign;
    sum_d.near_sign       = near_negative ? align_q.small_sign : align_q.big_sign;
    sum_d.near_path       = subtract && (align_q.shift <= SHIFT_W'(1));
    sum_d.near_equal      = near_equal;
    sum_d.big_exponent    = align_q.big_exponent;
    sum_d.far_sum         = far_sum;
    sum_d.far_sticky      = far_sticky;
    sum_d.near_difference = near_negative ? near_reverse : near_forward[NEAR_W-1:0];
  end

  // RANK 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= align_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (align_valid_q) begin
      sum_q <= sum_d;
    end
  end

  // STAGE 3, FAR PATH: ONE-BIT NORMALIZE AND ROUND
  // The rounding increment is added to exponent and fraction together, so a
  // carry out of the fraction moves the exponent, turns a subnormal into a
  // normal and rounds the largest normal up to infinity.
  logic                           far_carry_out;
  logic                           far_hidden;
  logic                           far_exponent_above_one;
  significand_t                   far_significand;
  logic                           far_guard;
  logic                           far_round_sticky;
  exponent_t                      far_exponent;
  exponent_t                      far_field;
  logic                           round_lsb;
  logic                           round_guard;
  logic                           round_sticky;
  logic                           round_up;
  logic         [MAGNITUDE_W-1:0] round_increment;
  logic         [MAGNITUDE_W-1:0] far_rounded;
  logic                           far_overflow;
  logic         [    FLOAT_W-1:0] far_result;

  assign far_carry_out = sum_q.far_sum[FAR_W-1];
  assign far_hidden = sum_q.far_sum[FAR_W-2];
  assign far_exponent_above_one = (sum_q.big_exponent > EXPONENT_W'(1));

  // A sum below the hidden bit with the smallest exponent is subnormal and
  // exact, so it keeps its place.
  always_comb begin
    if (far_carry_out) begin
      far_significand  = sum_q.far_sum[FAR_W-1-:SIGNIFICAND_W];
      far_guard        = sum_q.far_sum[2];
      far_round_sticky = sum_q.far_sum[1] || sum_q.far_sum[0] || sum_q.far_sticky;
      far_exponent     = sum_q.big_exponent + EXPONENT_W'(1);
    end else if (far_hidden || !far_exponent_above_one) begin
      far_significand  = sum_q.far_sum[FAR_W-2-:SIGNIFICAND_W];
      far_guard        = sum_q.far_sum[1];
      far_round_sticky = sum_q.far_sum[0] || sum_q.far_sticky;
      far_exponent     = sum_q.big_exponent;
    end else begin
      far_significand  = sum_q.far_sum[FAR_W-3-:SIGNIFICAND_W];
      far_guard        = sum_q.far_sum[0];
      far_round_sticky = sum_q.far_sticky;
      far_exponent     = sum_q.big_exponent - EXPONENT_W'(1);
    end
  end

  assign far_field = far_significand[SIGNIFICAND_W-1] ? far_exponent : '0;

  // Round position
  always_comb begin
    if (sum_q.bf16) begin
      round_lsb    = far_significand[BFLOAT_LSB];
      round_guard  = far_significand[BFLOAT_LSB-1];
      round_sticky = (|far_significand[BFLOAT_LSB-2:0]) || far_guard || far_round_sticky;
    end else begin
      round_lsb    = far_significand[0];
      round_guard  = far_guard;
      round_sticky = far_round_sticky;
    end
  end

  assign round_up = round_guard && (round_lsb || round_sticky);
  assign round_increment = sum_q.bf16 ? (MAGNITUDE_W'(round_up) << BFLOAT_LSB)
      : MAGNITUDE_W'(round_up);
  assign far_rounded = {far_field, far_significand[FRACTION_W-1:0]} + round_increment;
  assign far_overflow = far_carry_out && (sum_q.big_exponent == EXPONENT_TOP);
  assign far_result = far_overflow ? {sum_q.big_sign, EXPONENT_MAX, FRACTION_W'(0)}
      : {sum_q.big_sign, far_rounded};

  // STAGE 3, NEAR PATH: LEADING ZEROS AND NORMALIZE
  // A floor bit placed big_exponent - 1 below the top caps the count, so a
  // result below the normal range stops at the smallest exponent as a
  // subnormal. The difference is exact and needs no rounding.
  logic      [ NEAR_W-1:0] near_floor;
  count_t                  near_count;
  logic      [ NEAR_W-1:0] near_normalized;
  exponent_t               near_exponent;
  exponent_t               near_field;
  logic                    near_zero;
  logic                    near_select;
  logic      [FLOAT_W-1:0] near_result;

  always_comb begin
    for (int bit_index = 0; bit_index < NEAR_W; bit_index++) begin
      near_floor[bit_index] = (sum_q.big_exponent == EXPONENT_W'(NEAR_W - bit_index));
    end
  end

  assign near_count = leading_zeros(sum_q.near_difference | near_floor);

  // The widest shift goes first because the top count bit settles first
  always_comb begin
    near_normalized = sum_q.near_difference;
    for (int level = COUNT_W - 1; level >= 0; level--) begin
      if (near_count[level]) begin
        near_normalized = near_normalized << (2 ** level);
      end
    end
  end

  assign near_exponent = sum_q.big_exponent - EXPONENT_W'(near_count);
  assign near_field = near_normalized[NEAR_W-1] ? near_exponent : '0;
  assign near_zero = (sum_q.near_difference == '0);

  // An exact zero from a subtract is +0 under round to nearest even
  assign near_result = near_zero ? '0 : {sum_q.near_sign, near_field, near_normalized[NEAR_W-2:1]};

  // Exponents one apart without cancellation leave a bit to round, so the
  // far path takes them.
  assign near_select = sum_q.near_path && (sum_q.near_equal || !sum_q.near_difference[NEAR_W-1]);

  // RESULT
  logic [FLOAT_W-1:0] result;

  always_comb begin
    if (sum_q.nan) begin
      result = CANONICAL_NAN;
    end else if (sum_q.infinity) begin
      result = {sum_q.infinity_sign, EXPONENT_MAX, FRACTION_W'(0)};
    end else if (near_select) begin
      result = near_result;
    end else begin
      result = far_result;
    end
  end

  assign valid_o = sum_valid_q;
  assign sum_o   = sum_q.bf16 ? FLOAT_W'(result[FLOAT_W-1-:BFLOAT_W]) : result;

  // ASSERTIONS
  `AMU_ASSERT_KNOWN(ValidInKnown, valid_i)
  `AMU_ASSERT(OperandsKnown, valid_i |-> !$isunknown({bf16_i, old_i[BFLOAT_W-1:0],
                                                      operand_i[BFLOAT_W-1:0]}))
  `AMU_ASSERT(Float32OperandsKnown, valid_i && !bf16_i |-> !$isunknown({old_i, operand_i}))
  `AMU_ASSERT_KNOWN(ValidOutKnown, valid_o)
  `AMU_ASSERT(SumKnown, valid_o |-> !$isunknown(sum_o))
  `AMU_ASSERT(Bfloat16UpperZero, valid_o && sum_q.bf16 |-> sum_o[FLOAT_W-1:BFLOAT_W] == '0)
  `AMU_ASSERT(NearExact, valid_o && near_select |-> !near_normalized[0])

  // COVERAGE
  `AMU_COVER(NearCancel, valid_o && near_select && !near_zero && near_count > count_t'(8))
  `AMU_COVER(NearSubnormal, valid_o && near_select && !near_zero && near_field == '0)
  `AMU_COVER(FarSubnormal,
             valid_o && !near_select && !sum_q.nan && !sum_q.infinity && far_field == '0)
  `AMU_COVER(RoundUp, valid_o && !near_select && round_up)
  `AMU_COVER(RoundTieEven, valid_o && !near_select && round_guard && !round_sticky && !round_lsb)
  `AMU_COVER(
      Overflow,
      valid_o && !sum_q.infinity && !sum_q.nan && (result[MAGNITUDE_W-1:FRACTION_W] == EXPONENT_MAX))
  `AMU_COVER(Bfloat16RoundUp, valid_o && sum_q.bf16 && !near_select && round_up)

endmodule
