// =============================================================================
// slv_fp_pkg.sv : FP32 field helpers, normalize and round
// =============================================================================

package slv_fp_pkg;

  import slv_pkg::*;

  // ---------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------
  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRACTION_W = 23;
  localparam int unsigned SIG_W = FRACTION_W + 1;
  localparam int unsigned EXP_BIAS = 127;
  localparam int unsigned EXP_MAX = 255;

  // Exponent with headroom for products and normalize shifts
  localparam int unsigned WIDE_EXP_W = 10;

  // Significand ready for rounding: leading one, 23 fraction bits, guard, sticky
  localparam int unsigned ROUND_SIG_W = SIG_W + 2;

  localparam fp32_t FP32_QNAN = 32'h7FC0_0000;
  localparam fp32_t FP32_INF = 32'h7F80_0000;

  typedef logic signed [WIDE_EXP_W-1:0] wide_exp_t;
  typedef logic [ROUND_SIG_W-1:0] round_sig_t;

  // Result forced by the operands, decided in the first stage
  typedef enum logic [1:0] {
    FP_SPECIAL_NONE = 2'd0,
    FP_SPECIAL_ZERO = 2'd1,
    FP_SPECIAL_INF  = 2'd2,
    FP_SPECIAL_NAN  = 2'd3
  } fp_special_e;

  // ---------------------------------------------------------------------------
  // Classification, subnormals count as zero
  // ---------------------------------------------------------------------------
  // Each classifier reads only the fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp_is_zero(fp32_t value);
    return value[30:23] == '0;
  endfunction

  function automatic logic fp_is_inf(fp32_t value);
    return value[30:23] == '1 && value[22:0] == '0;
  endfunction

  function automatic logic fp_is_nan(fp32_t value);
    return value[30:23] == '1 && value[22:0] != '0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SIG_W-1:0] fp_significand(fp32_t value);
    return fp_is_zero(value) ? '0 : {1'b1, value[22:0]};
  endfunction

  // Hidden bit always set, for multiplier operands whose zero case is flagged
  // beside the product. The zero test then stays off the multiplier's path.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SIG_W-1:0] fp_normal_significand(fp32_t value);
    return {1'b1, value[22:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Leading-zero count and left shift, MSB of the result set unless zero
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [6:0]  count;
    logic [63:0] value;
  } fp_norm_t;

  // Leading zeros by a tree of pairs, 63 for a zero value. The count bits do
  // not wait for the shift, so an exponent taken from them stays short.
  function automatic logic [5:0] fp_leading_zeros64(logic [63:0] value);
    logic [31:0]      zero_2;
    logic [31:0][0:0] count_2;
    logic [15:0]      zero_4;
    logic [15:0][1:0] count_4;
    logic [ 7:0]      zero_8;
    logic [ 7:0][2:0] count_8;
    logic [ 3:0]      zero_16;
    logic [ 3:0][3:0] count_16;
    logic             zero_upper_32;
    logic [ 1:0][4:0] count_32;
    for (int group = 0; group < 32; group++) begin
      zero_2[group]  = !value[2*group+1] && !value[2*group];
      count_2[group] = !value[2*group+1];
    end
    for (int group = 0; group < 16; group++) begin
      zero_4[group]  = zero_2[2*group+1] && zero_2[2*group];
      count_4[group] = zero_2[2*group+1] ? {1'b1, count_2[2*group]} : {1'b0, count_2[2*group+1]};
    end
    for (int group = 0; group < 8; group++) begin
      zero_8[group]  = zero_4[2*group+1] && zero_4[2*group];
      count_8[group] = zero_4[2*group+1] ? {1'b1, count_4[2*group]} : {1'b0, count_4[2*group+1]};
    end
    for (int group = 0; group < 4; group++) begin
      zero_16[group]  = zero_8[2*group+1] && zero_8[2*group];
      count_16[group] = zero_8[2*group+1] ? {1'b1, count_8[2*group]} : {1'b0, count_8[2*group+1]};
    end
    for (int group = 0; group < 2; group++) begin
      count_32[group] = zero_16[2*group+1] ? {1'b1, count_16[2*group]} :
          {1'b0, count_16[2*group+1]};
    end
    zero_upper_32 = zero_16[3] && zero_16[2];
    return zero_upper_32 ? {1'b1, count_32[0]} : {1'b0, count_32[1]};
  endfunction

  // Shift by the count, the earliest count bit first
  function automatic logic [63:0] fp_shift_left64(logic [63:0] value, logic [5:0] count);
    logic [63:0] result;
    result = value;
    for (int step = 5; step >= 0; step--) begin
      if (count[step]) begin
        result = result << (1 << step);
      end
    end
    return result;
  endfunction

  function automatic fp_norm_t fp_normalize64(logic [63:0] value);
    fp_norm_t result;
    logic [5:0] count;
    count = fp_leading_zeros64(value);
    result.count = {1'b0, count};
    result.value = fp_shift_left64(value, count);
    return result;
  endfunction

  // Whole bytes of the count, count[5:3]
  function automatic fp_norm_t fp_normalize_coarse64(logic [63:0] value);
    fp_norm_t result;
    logic [5:0] count;
    count = fp_leading_zeros64(value) & 6'b111000;
    result.count = {1'b0, count};
    result.value = fp_shift_left64(value, count);
    return result;
  endfunction

  // The rest of the count after the coarse step, count[2:0]
  function automatic fp_norm_t fp_normalize_fine64(fp_norm_t coarse);
    fp_norm_t result;
    logic [5:0] count;
    count = fp_leading_zeros64({coarse.value[63:56], 56'd0}) & 6'b000111;
    result.count = coarse.count | {1'b0, count};
    result.value = fp_shift_left64(coarse.value, count);
    return result;
  endfunction

  // Rounding significand from a normalized 64-bit value
  function automatic round_sig_t fp_round_sig64(logic [63:0] value);
    return {value[63:39], |value[38:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Round to nearest even and pack
  // ---------------------------------------------------------------------------
  // exponent is the biased exponent of the leading one. Results below the
  // normal range are flushed after rounding to 24 bits, so a value within
  // half an ulp of the smallest normal rounds up to it.
  function automatic fp32_t fp_round_pack(logic sign, wide_exp_t exponent, round_sig_t sig);
    logic                       increment;
    logic      [     SIG_W-1:0] kept;
    logic      [       SIG_W:0] kept_plus;
    logic                       carry;
    logic      [FRACTION_W-1:0] fraction;
    logic                       overflow;
    logic                       underflow;
    wide_exp_t                  exponent_plus;

    // Both roundings and both exponents are formed before the round bit is known
    increment = sig[1] & (sig[0] | sig[2]);
    kept = sig[ROUND_SIG_W-1:2];
    kept_plus = {1'b0, kept} + (SIG_W + 1)'(1);
    exponent_plus = exponent + wide_exp_t'(1);
    carry = increment & kept_plus[SIG_W];
    fraction = increment ? kept_plus[FRACTION_W-1:0] : kept[FRACTION_W-1:0];
    overflow = carry ? (exponent_plus >= wide_exp_t'(EXP_MAX)) : (exponent >= wide_exp_t'(EXP_MAX));
    underflow = carry ? (exponent_plus <= 0) : (exponent <= 0);
    if (overflow) begin
      return {sign, 8'hFF, 23'd0};
    end else if (underflow) begin
      return {sign, 31'd0};
    end else begin
      return {sign, carry ? exponent_plus[EXP_W-1:0] : exponent[EXP_W-1:0], fraction};
    end
  endfunction

  function automatic fp32_t fp_special_value(fp_special_e special, logic sign);
    case (special)
      FP_SPECIAL_ZERO: return {sign, 31'd0};
      FP_SPECIAL_INF:  return {sign, 8'hFF, 23'd0};
      default:         return FP32_QNAN;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Compare and convert
  // ---------------------------------------------------------------------------
  // Ordered compare of two non-NaN values, +0 and -0 equal
  function automatic logic fp_less(fp32_t a, fp32_t b);
    logic [30:0] magnitude_a;
    logic [30:0] magnitude_b;
    magnitude_a = fp_is_zero(a) ? '0 : a[30:0];
    magnitude_b = fp_is_zero(b) ? '0 : b[30:0];
    if (a[31] != b[31]) begin
      return a[31] && (magnitude_a != '0 || magnitude_b != '0);
    end else if (!a[31]) begin
      return magnitude_a < magnitude_b;
    end else begin
      return magnitude_a > magnitude_b;
    end
  endfunction

  // Positive and finite, zero excluded
  function automatic logic fp_is_positive_finite(fp32_t value);
    return !value[31] && !fp_is_zero(value) && value[30:23] != '1;
  endfunction

  // 0 <= value < limit for a positive finite limit, whose sign is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp_in_range(fp32_t value, fp32_t limit);
    return fp_is_zero(value) || (!value[31] && value[30:0] < limit[30:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Exact conversion of an unsigned integer of up to 16 bits
  function automatic fp32_t fp_from_unsigned(logic [15:0] value);
    fp_norm_t normalized;
    normalized = fp_normalize64({value, 48'd0});
    if (value == '0) begin
      return '0;
    end
    return {1'b0, 8'(EXP_BIAS + 15 - normalized.count), normalized.value[62:40]};
  endfunction

endpackage
