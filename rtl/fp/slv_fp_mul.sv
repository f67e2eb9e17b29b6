// =============================================================================
// slv_fp_mul.sv : pipelined FP32 multiply
// =============================================================================

module slv_fp_mul
  import slv_pkg::*;
  import slv_fp_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t y
);

  localparam int unsigned HALF_W = SIG_W / 2;
  localparam int unsigned PRODUCT_W = 2 * SIG_W;

  // ---------------------------------------------------------------------------
  // Stage 1: unpack, special cases, partial products
  // ---------------------------------------------------------------------------
  logic        [SIG_W-1:0] sig_a;
  logic        [SIG_W-1:0] sig_b;
  fp_special_e             special;

  assign sig_a = fp_normal_significand(a);
  assign sig_b = fp_normal_significand(b);

  always_comb begin
    if (fp_is_nan(
            a
        ) || fp_is_nan(
            b
        ) || (fp_is_inf(
            a
        ) && fp_is_zero(
            b
        )) || (fp_is_zero(
            a
        ) && fp_is_inf(
            b
        ))) begin
      special = FP_SPECIAL_NAN;
    end else if (fp_is_inf(a) || fp_is_inf(b)) begin
      special = FP_SPECIAL_INF;
    end else if (fp_is_zero(a) || fp_is_zero(b)) begin
      special = FP_SPECIAL_ZERO;
    end else begin
      special = FP_SPECIAL_NONE;
    end
  end

  logic        [PRODUCT_W/2-1:0] partial_hh_s1;
  logic        [PRODUCT_W/2-1:0] partial_hl_s1;
  logic        [PRODUCT_W/2-1:0] partial_lh_s1;
  logic        [PRODUCT_W/2-1:0] partial_ll_s1;
  wide_exp_t                     exponent_s1;
  logic                          sign_s1;
  fp_special_e                   special_s1;

  always_ff @(posedge clk) begin
    if (en) begin
      partial_hh_s1 <= sig_a[SIG_W-1:HALF_W] * sig_b[SIG_W-1:HALF_W];
      partial_hl_s1 <= sig_a[SIG_W-1:HALF_W] * sig_b[HALF_W-1:0];
      partial_lh_s1 <= sig_a[HALF_W-1:0] * sig_b[SIG_W-1:HALF_W];
      partial_ll_s1 <= sig_a[HALF_W-1:0] * sig_b[HALF_W-1:0];
      exponent_s1   <= wide_exp_t'(a[30:23]) + wide_exp_t'(b[30:23]) - wide_exp_t'(EXP_BIAS);
      sign_s1       <= a[31] ^ b[31];
      special_s1    <= special;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial product sum
  // ---------------------------------------------------------------------------
  logic        [PRODUCT_W-1:0] product_s2;
  wide_exp_t                   exponent_s2;
  logic                        sign_s2;
  fp_special_e                 special_s2;

  always_ff @(posedge clk) begin
    if (en) begin
      product_s2 <= {partial_hh_s1, partial_ll_s1} +
          (PRODUCT_W'(partial_hl_s1) << HALF_W) + (PRODUCT_W'(partial_lh_s1) << HALF_W);
      exponent_s2 <= exponent_s1;
      sign_s2 <= sign_s1;
      special_s2 <= special_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: normalize by one, round, pack
  // ---------------------------------------------------------------------------
  round_sig_t round_sig;
  wide_exp_t  round_exponent;

  always_comb begin
    if (product_s2[PRODUCT_W-1]) begin
      round_sig = {product_s2[47:23], |product_s2[22:0]};
      round_exponent = exponent_s2 + wide_exp_t'(1);
    end else begin
      round_sig = {product_s2[46:22], |product_s2[21:0]};
      round_exponent = exponent_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      if (special_s2 == FP_SPECIAL_NONE) begin
        y <= fp_round_pack(sign_s2, round_exponent, round_sig);
      end else begin
        y <= fp_special_value(special_s2, sign_s2);
      end
    end
  end

endmodule
