// REFERENCE FP ADD
// Both operands are placed exactly on a grid of 2**-149, the smallest FP32
// subnormal step, added as wide integers and rounded once to the target
// format. BF16 is rounded straight from the exact sum, which equals the
// FP32 sum rounded again to BF16 because FP32 has more than 2 * 8 + 2
// significand bits.
function automatic logic [31:0] amu_ref_fadd(bit bf16, logic [31:0] a, logic [31:0] b);
  typedef logic [287:0] wide_t;
  logic [31:0] x;
  logic [31:0] y;
  logic [7:0] exp_x, exp_y;
  logic [22:0] frac_x, frac_y;
  bit nan_x, nan_y, inf_x, inf_y;
  wide_t mag_x, mag_y, sum, rem, half, quot;
  bit sign;
  int top;
  int frac_bits;
  int min_step;  // log2 of the smallest subnormal step on the grid
  int shift;
  int biased;
  logic [30:0] field;

  // widen BF16 to FP32, which is exact
  x = bf16 ? {a[15:0], 16'h0000} : a;
  y = bf16 ? {b[15:0], 16'h0000} : b;
  frac_bits = bf16 ? 7 : 23;
  min_step = bf16 ? 16 : 0;
  exp_x = x[30:23];
  exp_y = y[30:23];
  frac_x = x[22:0];
  frac_y = y[22:0];
  nan_x = exp_x == 8'hFF && frac_x != 0;
  nan_y = exp_y == 8'hFF && frac_y != 0;
  inf_x = exp_x == 8'hFF && frac_x == 0;
  inf_y = exp_y == 8'hFF && frac_y == 0;

  // special operands
  if (nan_x || nan_y || (inf_x && inf_y && x[31] != y[31]))
    return bf16 ? 32'h0000_7FC0 : 32'h7FC0_0000;
  if (inf_x || inf_y) begin
    sign = inf_x ? x[31] : y[31];
    return bf16 ? {16'h0000, sign, 15'h7F80} : {sign, 31'h7F80_0000};
  end

  // exact magnitudes on the grid
  mag_x = wide_t'({exp_x != 0, frac_x}) << ((exp_x == 0) ? 0 : exp_x - 1);
  mag_y = wide_t'({exp_y != 0, frac_y}) << ((exp_y == 0) ? 0 : exp_y - 1);

  // exact signed sum as sign and magnitude
  if (x[31] == y[31]) begin
    sum  = mag_x + mag_y;
    sign = x[31];
  end else if (mag_x >= mag_y) begin
    sum  = mag_x - mag_y;
    sign = x[31];
  end else begin
    sum  = mag_y - mag_x;
    sign = y[31];
  end

  // an exact zero is +0 unless both operands are -0
  if (sum == 0) begin
    sign = x[31] && y[31];
    return bf16 ? {16'h0000, sign, 15'h0000} : {sign, 31'h0000_0000};
  end

  // one rounding, to nearest with ties to even
  top = 0;
  for (int i = $bits(wide_t) - 1; i >= 0; i--) begin
    if (sum[i]) begin
      top = i;
      break;
    end
  end
  if (top >= 23) begin
    shift  = top - frac_bits;
    biased = top - 22;
  end else begin
    shift  = min_step;
    biased = 0;
  end
  quot = sum >> shift;
  rem  = sum & ((wide_t'(1) << shift) - 1);
  half = (shift == 0) ? wide_t'(0) : wide_t'(1) << (shift - 1);
  if (shift != 0 && (rem > half || (rem == half && quot[0]))) quot = quot + 1;

  // carry out of the significand
  if (biased != 0 && quot[frac_bits+1]) begin
    quot   = quot >> 1;
    biased = biased + 1;
  end
  if (biased >= 255) return bf16 ? {16'h0000, sign, 15'h7F80} : {sign, 31'h7F80_0000};

  // a subnormal that rounds up to the smallest normal carries into the exponent field
  if (biased == 0) field = 31'(quot);
  else field = (31'(biased) << frac_bits) | 31'(quot & ((wide_t'(1) << frac_bits) - 1));
  return bf16 ? {16'h0000, sign, field[14:0]} : {sign, field};
endfunction
