// =============================================================================
// slv_fp_add.sv : pipelined FP32 add
// =============================================================================

module slv_fp_add
  import slv_pkg::*;
  import slv_fp_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    input  fp32_t b,
    output fp32_t y
);

  // Significand with guard, round and sticky bits
  localparam int unsigned ALIGN_W = SIG_W + 3;
  localparam int unsigned SUM_W = ALIGN_W + 1;
  localparam int unsigned SHIFT_W = 5;

  // ---------------------------------------------------------------------------
  // Stage 1: unpack, order by magnitude, special cases
  // ---------------------------------------------------------------------------
  logic        [30:0] magnitude_a;
  logic        [30:0] magnitude_b;
  logic               a_larger;
  fp_special_e        special;
  logic               special_sign;

  assign magnitude_a = fp_is_zero(a) ? '0 : a[30:0];
  assign magnitude_b = fp_is_zero(b) ? '0 : b[30:0];
  assign a_larger = magnitude_a >= magnitude_b;

  always_comb begin
    special_sign = a[31];
    if (fp_is_nan(a) || fp_is_nan(b) || (fp_is_inf(a) && fp_is_inf(b) && (a[31] != b[31]))) begin
      special = FP_SPECIAL_NAN;
    end else if (fp_is_inf(a)) begin
      special = FP_SPECIAL_INF;
    end else if (fp_is_inf(b)) begin
      special = FP_SPECIAL_INF;
      special_sign = b[31];
    end else if (fp_is_zero(a) && fp_is_zero(b)) begin
      special = FP_SPECIAL_ZERO;
      special_sign = a[31] & b[31];
    end else begin
      special = FP_SPECIAL_NONE;
    end
  end

  logic        [SIG_W-1:0] big_sig_s1;
  logic        [SIG_W-1:0] small_sig_s1;
  logic        [EXP_W-1:0] big_exponent_s1;
  logic        [EXP_W-1:0] exponent_diff_s1;
  logic                    sign_s1;
  logic                    subtract_s1;
  fp_special_e             special_s1;
  logic                    special_sign_s1;

  always_ff @(posedge clk) begin
    if (en) begin
      big_sig_s1 <= a_larger ? fp_significand(a) : fp_significand(b);
      small_sig_s1 <= a_larger ? fp_significand(b) : fp_significand(a);
      big_exponent_s1 <= a_larger ? magnitude_a[30:23] : magnitude_b[30:23];
      exponent_diff_s1 <= a_larger ? magnitude_a[30:23] - magnitude_b[30:23] :
          magnitude_b[30:23] - magnitude_a[30:23];
      sign_s1 <= a_larger ? a[31] : b[31];
      subtract_s1 <= a[31] ^ b[31];
      special_s1 <= special;
      special_sign_s1 <= special_sign;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: align the smaller operand, add or subtract
  // ---------------------------------------------------------------------------
  logic [              SHIFT_W-1:0] shift;
  logic [SIG_W+ALIGN_W+SHIFT_W-1:0] shifted;
  logic [              ALIGN_W-1:0] aligned;

  assign shift = (exponent_diff_s1 > EXP_W'(ALIGN_W)) ? SHIFT_W'(ALIGN_W) :
      exponent_diff_s1[SHIFT_W-1:0];
  assign shifted = {small_sig_s1, (ALIGN_W + SHIFT_W)'(0)} >> shift;
  assign aligned = {shifted[SIG_W+ALIGN_W+SHIFT_W-1-:ALIGN_W-1], |shifted[SIG_W+SHIFT_W:0]};

  logic        [SUM_W-1:0] sum_s2;
  logic        [EXP_W-1:0] big_exponent_s2;
  logic                    sign_s2;
  fp_special_e             special_s2;
  logic                    special_sign_s2;

  always_ff @(posedge clk) begin
    if (en) begin
      if (subtract_s1) begin
        sum_s2 <= {1'b0, big_sig_s1, 3'b000} - {1'b0, aligned};
      end else begin
        sum_s2 <= {1'b0, big_sig_s1, 3'b000} + {1'b0, aligned};
      end
      big_exponent_s2 <= big_exponent_s1;
      sign_s2         <= sign_s1;
      special_s2      <= special_s1;
      special_sign_s2 <= special_sign_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: normalize
  // ---------------------------------------------------------------------------
  fp_norm_t normalized;

  assign normalized = fp_normalize64({sum_s2, (64 - SUM_W)'(0)});

  round_sig_t  round_sig_s3;
  wide_exp_t   exponent_s3;
  logic        sign_s3;
  fp_special_e special_s3;
  logic        special_sign_s3;

  always_ff @(posedge clk) begin
    if (en) begin
      round_sig_s3 <= fp_round_sig64(normalized.value);
      exponent_s3  <= wide_exp_t'(big_exponent_s2) + wide_exp_t'(1) - wide_exp_t'(normalized.count);
      sign_s3      <= sign_s2;
      if (special_s2 == FP_SPECIAL_NONE && sum_s2 == '0) begin
        special_s3      <= FP_SPECIAL_ZERO;
        special_sign_s3 <= 1'b0;
      end else begin
        special_s3      <= special_s2;
        special_sign_s3 <= special_sign_s2;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: round, pack
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (en) begin
      if (special_s3 == FP_SPECIAL_NONE) begin
        y <= fp_round_pack(sign_s3, exponent_s3, round_sig_s3);
      end else begin
        y <= fp_special_value(special_s3, special_sign_s3);
      end
    end
  end

endmodule
