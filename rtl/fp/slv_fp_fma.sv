// =============================================================================
// slv_fp_fma.sv : pipelined FP32 fused multiply-add
// =============================================================================

module slv_fp_fma
  import slv_pkg::*;
  import slv_fp_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    input  fp32_t b,
    input  fp32_t c,
    output fp32_t y
);

  localparam int unsigned HALF_W = SIG_W / 2;
  localparam int unsigned PRODUCT_W = 2 * SIG_W;
  localparam int unsigned ALIGN_W = PRODUCT_W + 3;
  localparam int unsigned SUM_W = ALIGN_W + 1;
  localparam int unsigned SHIFT_W = 6;

  // ---------------------------------------------------------------------------
  // Stage 1: unpack, special cases, partial products
  // ---------------------------------------------------------------------------
  logic        [SIG_W-1:0] sig_a;
  logic        [SIG_W-1:0] sig_b;
  logic                    product_sign;
  logic                    product_inf;
  logic                    product_zero;
  fp_special_e             special;
  logic                    special_sign;

  assign sig_a = fp_normal_significand(a);
  assign sig_b = fp_normal_significand(b);
  assign product_sign = a[31] ^ b[31];
  assign product_inf = fp_is_inf(a) || fp_is_inf(b);
  assign product_zero = fp_is_zero(a) || fp_is_zero(b);

  always_comb begin
    special_sign = product_sign;
    if (fp_is_nan(
            a
        ) || fp_is_nan(
            b
        ) || fp_is_nan(
            c
        ) || (product_inf && product_zero) || (product_inf && fp_is_inf(
            c
        ) && (product_sign != c[31]))) begin
      special = FP_SPECIAL_NAN;
    end else if (product_inf) begin
      special = FP_SPECIAL_INF;
    end else if (fp_is_inf(c)) begin
      special = FP_SPECIAL_INF;
      special_sign = c[31];
    end else if (product_zero && fp_is_zero(c)) begin
      special = FP_SPECIAL_ZERO;
      special_sign = product_sign & c[31];
    end else begin
      special = FP_SPECIAL_NONE;
    end
  end

  logic        [PRODUCT_W/2-1:0] partial_hh_s1;
  logic        [PRODUCT_W/2-1:0] partial_hl_s1;
  logic        [PRODUCT_W/2-1:0] partial_lh_s1;
  logic        [PRODUCT_W/2-1:0] partial_ll_s1;
  wide_exp_t                     product_exponent_s1;
  logic                          product_sign_s1;
  logic                          product_zero_s1;
  logic        [      SIG_W-1:0] addend_sig_s1;
  logic        [      EXP_W-1:0] addend_exponent_s1;
  logic                          addend_sign_s1;
  fp_special_e                   special_s1;
  logic                          special_sign_s1;

  always_ff @(posedge clk) begin
    if (en) begin
      partial_hh_s1       <= sig_a[SIG_W-1:HALF_W] * sig_b[SIG_W-1:HALF_W];
      partial_hl_s1       <= sig_a[SIG_W-1:HALF_W] * sig_b[HALF_W-1:0];
      partial_lh_s1       <= sig_a[HALF_W-1:0] * sig_b[SIG_W-1:HALF_W];
      partial_ll_s1       <= sig_a[HALF_W-1:0] * sig_b[HALF_W-1:0];
      product_exponent_s1 <= wide_exp_t'(a[30:23]) + wide_exp_t'(b[30:23]) - wide_exp_t'(EXP_BIAS);
      product_sign_s1     <= product_sign;
      product_zero_s1     <= product_zero;
      addend_sig_s1       <= fp_significand(c);
      addend_exponent_s1  <= fp_is_zero(c) ? '0 : c[30:23];
      addend_sign_s1      <= c[31];
      special_s1          <= special;
      special_sign_s1     <= special_sign;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial product sum, alignment for both product exponents
  // ---------------------------------------------------------------------------
  // Exponent order and alignment shift, for a product below 2 (index 0) and
  // at or above 2 (index 1), decided before the product is known
  typedef struct packed {
    logic               product_above;
    logic               exponents_equal;
    logic [SHIFT_W-1:0] shift_addend;
    logic [SHIFT_W-1:0] shift_product;
  } align_case_t;

  function automatic logic [SHIFT_W-1:0] align_shift(wide_exp_t difference);
    return (difference > wide_exp_t'(ALIGN_W)) ? SHIFT_W'(ALIGN_W) : difference[SHIFT_W-1:0];
  endfunction

  align_case_t [1:0] align_case;

  always_comb begin
    for (int carry = 0; carry < 2; carry++) begin
      wide_exp_t difference;
      difference = product_exponent_s1 + wide_exp_t'(carry) - wide_exp_t'(addend_exponent_s1);
      align_case[carry].product_above = difference > 0;
      align_case[carry].exponents_equal = difference == 0;
      align_case[carry].shift_addend = align_shift(difference);
      align_case[carry].shift_product = align_shift(-difference);
    end
  end

  logic        [PRODUCT_W-1:0] product_s2;
  wide_exp_t                   product_exponent_s2;
  align_case_t [          1:0] align_case_s2;
  logic                        product_sign_s2;
  logic                        product_zero_s2;
  logic        [    SIG_W-1:0] addend_sig_s2;
  logic        [    EXP_W-1:0] addend_exponent_s2;
  logic                        addend_sign_s2;
  fp_special_e                 special_s2;
  logic                        special_sign_s2;

  always_ff @(posedge clk) begin
    if (en) begin
      product_s2 <= {partial_hh_s1, partial_ll_s1} +
          (PRODUCT_W'(partial_hl_s1) << HALF_W) + (PRODUCT_W'(partial_lh_s1) << HALF_W);
      product_exponent_s2 <= product_exponent_s1;
      align_case_s2 <= align_case;
      product_sign_s2 <= product_sign_s1;
      product_zero_s2 <= product_zero_s1;
      addend_sig_s2 <= addend_sig_s1;
      addend_exponent_s2 <= addend_exponent_s1;
      addend_sign_s2 <= addend_sign_s1;
      special_s2 <= special_s1;
      special_sign_s2 <= special_sign_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: normalize the product by one, order the operands by magnitude
  // ---------------------------------------------------------------------------
  logic                        product_carry;
  align_case_t                 align;
  logic        [PRODUCT_W-1:0] product_norm;
  wide_exp_t                   product_norm_exponent;
  logic        [PRODUCT_W-1:0] addend_wide;
  logic                        significand_above;
  logic                        product_larger;

  assign product_carry = product_s2[PRODUCT_W-1];
  assign align = align_case_s2[product_carry];
  assign product_norm = product_carry ? product_s2 : {product_s2[PRODUCT_W-2:0], 1'b0};
  assign product_norm_exponent = product_exponent_s2 + wide_exp_t'(product_carry);
  assign addend_wide = {addend_sig_s2, SIG_W'(0)};

  // Both significand compares run beside the normalizing select
  assign significand_above = product_carry ? (product_s2 >= addend_wide) :
      ({product_s2[PRODUCT_W-2:0], 1'b0} >= addend_wide);

  // A zero product never wins, a zero addend always loses
  assign product_larger = !product_zero_s2 && (!addend_sig_s2[SIG_W-1] || align.product_above ||
      (align.exponents_equal && significand_above));

  logic        [PRODUCT_W-1:0] big_sig_s3;
  logic        [PRODUCT_W-1:0] small_sig_s3;
  logic        [  SHIFT_W-1:0] shift_s3;
  wide_exp_t                   big_exponent_s3;
  logic                        sign_s3;
  logic                        subtract_s3;
  fp_special_e                 special_s3;
  logic                        special_sign_s3;

  always_ff @(posedge clk) begin
    if (en) begin
      big_sig_s3 <= product_larger ? product_norm : addend_wide;
      small_sig_s3 <= product_zero_s2 ? '0 : (product_larger ? addend_wide : product_norm);
      shift_s3 <= product_larger ? align.shift_addend : align.shift_product;
      big_exponent_s3 <= product_larger ? product_norm_exponent : wide_exp_t'(addend_exponent_s2);
      sign_s3 <= product_larger ? product_sign_s2 : addend_sign_s2;
      subtract_s3 <= product_sign_s2 ^ addend_sign_s2;
      special_s3 <= special_s2;
      special_sign_s3 <= special_sign_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: align the smaller operand
  // ---------------------------------------------------------------------------
  logic [PRODUCT_W+ALIGN_W+2-1:0] shifted;

  assign shifted = {small_sig_s3, (ALIGN_W + 2)'(0)} >> shift_s3;

  logic        [PRODUCT_W-1:0] big_sig_s4;
  logic        [  ALIGN_W-1:0] aligned_s4;
  wide_exp_t                   big_exponent_s4;
  logic                        sign_s4;
  logic                        subtract_s4;
  fp_special_e                 special_s4;
  logic                        special_sign_s4;

  always_ff @(posedge clk) begin
    if (en) begin
      big_sig_s4      <= big_sig_s3;
      aligned_s4      <= {shifted[$bits(shifted)-1-:ALIGN_W-1], |shifted[PRODUCT_W+2:0]};
      big_exponent_s4 <= big_exponent_s3;
      sign_s4         <= sign_s3;
      subtract_s4     <= subtract_s3;
      special_s4      <= special_s3;
      special_sign_s4 <= special_sign_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: add or subtract
  // ---------------------------------------------------------------------------
  logic        [SUM_W-1:0] sum_s5;
  wide_exp_t               big_exponent_s5;
  logic                    sign_s5;
  fp_special_e             special_s5;
  logic                    special_sign_s5;

  always_ff @(posedge clk) begin
    if (en) begin
      if (subtract_s4) begin
        sum_s5 <= {1'b0, big_sig_s4, 3'b000} - {1'b0, aligned_s4};
      end else begin
        sum_s5 <= {1'b0, big_sig_s4, 3'b000} + {1'b0, aligned_s4};
      end
      big_exponent_s5 <= big_exponent_s4;
      sign_s5         <= sign_s4;
      special_s5      <= special_s4;
      special_sign_s5 <= special_sign_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: leading-zero count and coarse shift
  // ---------------------------------------------------------------------------
  fp_norm_t coarse;

  assign coarse = fp_normalize_coarse64({sum_s5, (64 - SUM_W)'(0)});

  // Only the sum is kept, because the coarse steps shift in zeros below it
  logic        [SUM_W-1:0] coarse_sig_s6;
  wide_exp_t               exponent_s6;
  logic                    sign_s6;
  fp_special_e             special_s6;
  logic                    special_sign_s6;

  always_ff @(posedge clk) begin
    if (en) begin
      coarse_sig_s6 <= coarse.value[63-:SUM_W];
      exponent_s6   <= big_exponent_s5 + wide_exp_t'(1) - wide_exp_t'(coarse.count);
      sign_s6       <= sign_s5;
      if (special_s5 == FP_SPECIAL_NONE && sum_s5 == '0) begin
        special_s6      <= FP_SPECIAL_ZERO;
        special_sign_s6 <= 1'b0;
      end else begin
        special_s6      <= special_s5;
        special_sign_s6 <= special_sign_s5;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: fine shift, round, pack
  // ---------------------------------------------------------------------------
  fp_norm_t  normalized;
  wide_exp_t exponent;

  assign normalized = fp_normalize_fine64('{count: '0, value: {coarse_sig_s6, (64 - SUM_W)'(0)}});
  assign exponent   = exponent_s6 - wide_exp_t'(normalized.count);

  always_ff @(posedge clk) begin
    if (en) begin
      if (special_s6 == FP_SPECIAL_NONE) begin
        y <= fp_round_pack(sign_s6, exponent, fp_round_sig64(normalized.value));
      end else begin
        y <= fp_special_value(special_s6, special_sign_s6);
      end
    end
  end

endmodule
