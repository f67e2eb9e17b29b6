// =============================================================================
// slv_fp_recip.sv : FP32 reciprocal, seed table and two Newton steps
// =============================================================================

module slv_fp_recip
  import slv_pkg::*;
  import slv_fp_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    output fp32_t y
);

  // ---------------------------------------------------------------------------
  // Fixed-point formats (fraction bits)
  // ---------------------------------------------------------------------------
  // significand 23, seed 12, first estimate 24, final estimate 32
  localparam int unsigned SEED_W = 12;
  localparam int unsigned SEED_INDEX_W = 8;
  localparam int unsigned FIRST_W = 25;
  localparam int unsigned FIRST_SPLIT = 12;
  localparam int unsigned FIRST_TOP_W = 17;
  localparam int unsigned ERROR1_W = 15;
  localparam int unsigned ERROR2_W = 17;
  localparam int unsigned FINAL_W = 33;

  // Entry i is round(2^12 / (1 + (i + 0.5) / 256))
  localparam logic [SEED_W-1:0] SEED_TABLE[2**SEED_INDEX_W] = '{
      12'd4088,
      12'd4072,
      12'd4056,
      12'd4041,
      12'd4025,
      12'd4010,
      12'd3995,
      12'd3979,
      12'd3964,
      12'd3949,
      12'd3935,
      12'd3920,
      12'd3905,
      12'd3891,
      12'd3876,
      12'd3862,
      12'd3848,
      12'd3834,
      12'd3820,
      12'd3806,
      12'd3792,
      12'd3779,
      12'd3765,
      12'd3752,
      12'd3738,
      12'd3725,
      12'd3712,
      12'd3699,
      12'd3686,
      12'd3673,
      12'd3660,
      12'd3647,
      12'd3635,
      12'd3622,
      12'd3610,
      12'd3597,
      12'd3585,
      12'd3573,
      12'd3561,
      12'd3548,
      12'd3537,
      12'd3525,
      12'd3513,
      12'd3501,
      12'd3489,
      12'd3478,
      12'd3466,
      12'd3455,
      12'd3444,
      12'd3432,
      12'd3421,
      12'd3410,
      12'd3399,
      12'd3388,
      12'd3377,
      12'd3366,
      12'd3355,
      12'd3345,
      12'd3334,
      12'd3324,
      12'd3313,
      12'd3303,
      12'd3292,
      12'd3282,
      12'd3272,
      12'd3262,
      12'd3251,
      12'd3241,
      12'd3231,
      12'd3221,
      12'd3212,
      12'd3202,
      12'd3192,
      12'd3182,
      12'd3173,
      12'd3163,
      12'd3154,
      12'd3144,
      12'd3135,
      12'd3125,
      12'd3116,
      12'd3107,
      12'd3098,
      12'd3089,
      12'd3080,
      12'd3071,
      12'd3062,
      12'd3053,
      12'd3044,
      12'd3035,
      12'd3026,
      12'd3017,
      12'd3009,
      12'd3000,
      12'd2992,
      12'd2983,
      12'd2975,
      12'd2966,
      12'd2958,
      12'd2950,
      12'd2941,
      12'd2933,
      12'd2925,
      12'd2917,
      12'd2909,
      12'd2901,
      12'd2893,
      12'd2885,
      12'd2877,
      12'd2869,
      12'd2861,
      12'd2853,
      12'd2846,
      12'd2838,
      12'd2830,
      12'd2823,
      12'd2815,
      12'd2807,
      12'd2800,
      12'd2792,
      12'd2785,
      12'd2778,
      12'd2770,
      12'd2763,
      12'd2756,
      12'd2749,
      12'd2741,
      12'd2734,
      12'd2727,
      12'd2720,
      12'd2713,
      12'd2706,
      12'd2699,
      12'd2692,
      12'd2685,
      12'd2678,
      12'd2672,
      12'd2665,
      12'd2658,
      12'd2651,
      12'd2645,
      12'd2638,
      12'd2631,
      12'd2625,
      12'd2618,
      12'd2612,
      12'd2605,
      12'd2599,
      12'd2592,
      12'd2586,
      12'd2580,
      12'd2573,
      12'd2567,
      12'd2561,
      12'd2554,
      12'd2548,
      12'd2542,
      12'd2536,
      12'd2530,
      12'd2524,
      12'd2518,
      12'd2512,
      12'd2506,
      12'd2500,
      12'd2494,
      12'd2488,
      12'd2482,
      12'd2476,
      12'd2470,
      12'd2464,
      12'd2459,
      12'd2453,
      12'd2447,
      12'd2441,
      12'd2436,
      12'd2430,
      12'd2424,
      12'd2419,
      12'd2413,
      12'd2408,
      12'd2402,
      12'd2397,
      12'd2391,
      12'd2386,
      12'd2380,
      12'd2375,
      12'd2370,
      12'd2364,
      12'd2359,
      12'd2354,
      12'd2348,
      12'd2343,
      12'd2338,
      12'd2333,
      12'd2328,
      12'd2322,
      12'd2317,
      12'd2312,
      12'd2307,
      12'd2302,
      12'd2297,
      12'd2292,
      12'd2287,
      12'd2282,
      12'd2277,
      12'd2272,
      12'd2267,
      12'd2262,
      12'd2257,
      12'd2253,
      12'd2248,
      12'd2243,
      12'd2238,
      12'd2233,
      12'd2229,
      12'd2224,
      12'd2219,
      12'd2215,
      12'd2210,
      12'd2205,
      12'd2201,
      12'd2196,
      12'd2191,
      12'd2187,
      12'd2182,
      12'd2178,
      12'd2173,
      12'd2169,
      12'd2164,
      12'd2160,
      12'd2155,
      12'd2151,
      12'd2147,
      12'd2142,
      12'd2138,
      12'd2133,
      12'd2129,
      12'd2125,
      12'd2120,
      12'd2116,
      12'd2112,
      12'd2108,
      12'd2103,
      12'd2099,
      12'd2095,
      12'd2091,
      12'd2087,
      12'd2083,
      12'd2078,
      12'd2074,
      12'd2070,
      12'd2066,
      12'd2062,
      12'd2058,
      12'd2054,
      12'd2050
  };

  // ---------------------------------------------------------------------------
  // Stage 1: unpack, special cases, seed
  // ---------------------------------------------------------------------------
  fp_special_e special;

  always_comb begin
    if (fp_is_nan(a)) begin
      special = FP_SPECIAL_NAN;
    end else if (fp_is_zero(a)) begin
      special = FP_SPECIAL_INF;
    end else if (fp_is_inf(a)) begin
      special = FP_SPECIAL_ZERO;
    end else begin
      special = FP_SPECIAL_NONE;
    end
  end

  logic        [ SIG_W-1:0] sig_s1;
  logic        [SEED_W-1:0] seed_s1;
  wide_exp_t                exponent_s1;
  logic                     exact_s1;
  logic                     sign_s1;
  fp_special_e              special_s1;

  always_ff @(posedge clk) begin
    if (en) begin
      sig_s1 <= {1'b1, a[22:0]};
      seed_s1 <= SEED_TABLE[a[22-:SEED_INDEX_W]];
      exact_s1 <= a[22:0] == '0;
      exponent_s1 <= wide_exp_t'(2 * EXP_BIAS - 1) - wide_exp_t'(a[30:23]) +
          wide_exp_t'(a[22:0] == '0);
      sign_s1 <= a[31];
      special_s1 <= special;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: first product, m * y0
  // ---------------------------------------------------------------------------
  // Only the bits around 2^-7 to 2^-21 of the first product are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [SIG_W+SEED_W-1:0] product1_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       SIG_W-1:0] sig_s2;
  logic        [      SEED_W-1:0] seed_s2;
  wide_exp_t                      exponent_s2;
  logic                           exact_s2;
  logic                           sign_s2;
  fp_special_e                    special_s2;

  always_ff @(posedge clk) begin
    if (en) begin
      product1_s2 <= sig_s1 * seed_s1;
      sig_s2      <= sig_s1;
      seed_s2     <= seed_s1;
      exponent_s2 <= exponent_s1;
      exact_s2    <= exact_s1;
      sign_s2     <= sign_s1;
      special_s2  <= special_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: first step, y1 = y0 + y0 * (1 - m * y0)
  // ---------------------------------------------------------------------------
  // One's complement stands in for 1 - m * y0, one unit low at 2^-35. The
  // step is one product, y0 * (2^21 + error) / 2^9, so no add follows the
  // multiplier. 2^21 plus the signed error is a concatenation.
  localparam int unsigned SCALE1_W = ERROR1_W + 7;

  logic [       ERROR1_W-1:0] error1;
  logic [       SCALE1_W-1:0] scale1;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEED_W+SCALE1_W-1:0] step1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        FIRST_W-1:0] first;

  assign error1 = ~product1_s2[28-:ERROR1_W];
  assign scale1 = {~error1[ERROR1_W-1], {6{error1[ERROR1_W-1]}}, error1};
  assign step1  = (SEED_W + SCALE1_W)'(seed_s2) * scale1;
  assign first  = step1[9+:FIRST_W];

  logic        [FIRST_W-1:0] first_s3;
  logic        [  SIG_W-1:0] sig_s3;
  wide_exp_t                 exponent_s3;
  logic                      exact_s3;
  logic                      sign_s3;
  fp_special_e               special_s3;

  always_ff @(posedge clk) begin
    if (en) begin
      first_s3    <= first;
      sig_s3      <= sig_s2;
      exponent_s3 <= exponent_s2;
      exact_s3    <= exact_s2;
      sign_s3     <= sign_s2;
      special_s3  <= special_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: second product, split in two
  // ---------------------------------------------------------------------------
  logic        [SIG_W+FIRST_W-FIRST_SPLIT-1:0] product2_high_s4;
  logic        [        SIG_W+FIRST_SPLIT-1:0] product2_low_s4;
  logic        [                  FIRST_W-1:0] first_s4;
  wide_exp_t                                   exponent_s4;
  logic                                        exact_s4;
  logic                                        sign_s4;
  fp_special_e                                 special_s4;

  always_ff @(posedge clk) begin
    if (en) begin
      product2_high_s4 <= sig_s3 * first_s3[FIRST_W-1:FIRST_SPLIT];
      product2_low_s4  <= sig_s3 * first_s3[FIRST_SPLIT-1:0];
      first_s4         <= first_s3;
      exponent_s4      <= exponent_s3;
      exact_s4         <= exact_s3;
      sign_s4          <= sign_s3;
      special_s4       <= special_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: second product sum, m * y1 at 2^-47
  // ---------------------------------------------------------------------------
  // Only the bits around 2^-15 to 2^-31 of the second product are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [SIG_W+FIRST_W-1:0] product2_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [      FIRST_W-1:0] first_s5;
  wide_exp_t                       exponent_s5;
  logic                            exact_s5;
  logic                            sign_s5;
  fp_special_e                     special_s5;

  always_ff @(posedge clk) begin
    if (en) begin
      product2_s5 <= {product2_high_s4, FIRST_SPLIT'(0)} + (SIG_W + FIRST_W)'(product2_low_s4);
      first_s5    <= first_s4;
      exponent_s5 <= exponent_s4;
      exact_s5    <= exact_s4;
      sign_s5     <= sign_s4;
      special_s5  <= special_s4;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 6: second correction, y1 * (1 - m * y1)
  // ---------------------------------------------------------------------------
  logic signed [          ERROR2_W-1:0] error2;
  logic signed [FIRST_TOP_W+ERROR2_W:0] correction2_s6;
  logic        [           FIRST_W-1:0] first_s6;
  wide_exp_t                            exponent_s6;
  logic                                 exact_s6;
  logic                                 sign_s6;
  fp_special_e                          special_s6;

  assign error2 = ~product2_s5[32-:ERROR2_W];

  always_ff @(posedge clk) begin
    if (en) begin
      correction2_s6 <= $signed({1'b0, first_s5[FIRST_W-1-:FIRST_TOP_W]}) * error2;
      first_s6       <= first_s5;
      exponent_s6    <= exponent_s5;
      exact_s6       <= exact_s5;
      sign_s6        <= sign_s5;
      special_s6     <= special_s5;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: second step, y2 = y1 + correction at 2^-32
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [FINAL_W-1:0] final_s7;
  /* verilator lint_on UNUSEDSIGNAL */
  wide_exp_t                 exponent_s7;
  logic                      exact_s7;
  logic                      sign_s7;
  fp_special_e               special_s7;

  always_ff @(posedge clk) begin
    if (en) begin
      final_s7    <= {first_s6, 8'd0} + FINAL_W'(correction2_s6 >>> 15);
      exponent_s7 <= exponent_s6;
      exact_s7    <= exact_s6;
      sign_s7     <= sign_s6;
      special_s7  <= special_s6;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 8: round, pack
  // ---------------------------------------------------------------------------
  // The estimate lies in (0.5, 1) for every significand above one.
  round_sig_t round_sig;

  assign round_sig = exact_s7 ? {1'b1, (ROUND_SIG_W - 1)'(0)} : {final_s7[31:7], |final_s7[6:0]};

  always_ff @(posedge clk) begin
    if (en) begin
      if (special_s7 == FP_SPECIAL_NONE) begin
        y <= fp_round_pack(sign_s7, exponent_s7, round_sig);
      end else begin
        y <= fp_special_value(special_s7, sign_s7);
      end
    end
  end

endmodule
