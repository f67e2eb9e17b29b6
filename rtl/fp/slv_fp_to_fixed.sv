// =============================================================================
// slv_fp_to_fixed.sv : FP32 to saturating signed fixed point
// =============================================================================

// The result has INT_W integer bits, sign included, and FRAC_W fraction bits.
// Rounding is to nearest with ties away from zero. NaN gives zero and sets
// overflow, an infinity saturates.
module slv_fp_to_fixed
  import slv_fp_pkg::*;
#(
    parameter int unsigned INT_W  = 16,
    parameter int unsigned FRAC_W = 8,
    parameter int unsigned WIDTH  = INT_W + FRAC_W
) (
    input  logic                       clk,
    input  logic                       en,
    input  slv_pkg::fp32_t             a,
    output logic signed    [WIDTH-1:0] y,
    output logic                       overflow
);

  // Magnitude at twice the output resolution, one bit above the output range
  localparam int unsigned DOUBLE_W = WIDTH + 1;
  localparam int signed SHIFT_MAX = WIDTH - 23;
  localparam int signed SHIFT_MIN = -(SIG_W + 1);
  localparam int unsigned FIELD_W = SIG_W + 1 + DOUBLE_W;
  localparam int unsigned SHIFT_W = $clog2(FIELD_W);

  // ---------------------------------------------------------------------------
  // Stage 1: shift count, range check
  // ---------------------------------------------------------------------------
  wide_exp_t shift;

  // Left shift of the significand that gives twice the fixed-point value
  assign shift = wide_exp_t'(a[30:23]) - wide_exp_t'(EXP_BIAS + FRACTION_W) +
      wide_exp_t'(FRAC_W + 1);

  logic [  SIG_W-1:0] sig_s1;
  logic [SHIFT_W-1:0] position_s1;
  logic               sign_s1;
  logic               saturate_s1;
  logic               nan_s1;

  always_ff @(posedge clk) begin
    if (en) begin
      sig_s1 <= (shift < wide_exp_t'(SHIFT_MIN)) ? '0 : fp_significand(a);
      position_s1 <= (shift < wide_exp_t'(SHIFT_MIN)) ? '0 :
          SHIFT_W'(shift - wide_exp_t'(SHIFT_MIN));
      sign_s1 <= a[31];
      saturate_s1 <= !fp_is_nan(a) && (fp_is_inf(a) || shift > wide_exp_t'(SHIFT_MAX));
      nan_s1 <= fp_is_nan(a);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: shift, round
  // ---------------------------------------------------------------------------
  // Bits below half an output step only truncate
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ FIELD_W-1:0] field;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DOUBLE_W-1:0] doubled;

  // The significand enters below the point and moves up by the position
  assign field   = FIELD_W'(sig_s1) << position_s1;
  assign doubled = field[FIELD_W-1:SIG_W+1];

  logic [DOUBLE_W-1:0] magnitude_s2;
  logic                sign_s2;
  logic                saturate_s2;
  logic                nan_s2;

  always_ff @(posedge clk) begin
    if (en) begin
      magnitude_s2 <= DOUBLE_W'(({1'b0, doubled} + (DOUBLE_W + 1)'(1)) >> 1);
      sign_s2      <= sign_s1;
      saturate_s2  <= saturate_s1;
      nan_s2       <= nan_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: sign, saturate
  // ---------------------------------------------------------------------------
  localparam logic [DOUBLE_W-1:0] POSITIVE_LIMIT = DOUBLE_W'((64'd1 << (WIDTH - 1)) - 1);
  localparam logic [DOUBLE_W-1:0] NEGATIVE_LIMIT = DOUBLE_W'(64'd1 << (WIDTH - 1));

  logic out_of_range;

  assign out_of_range = saturate_s2 ||
      (sign_s2 ? (magnitude_s2 > NEGATIVE_LIMIT) : (magnitude_s2 > POSITIVE_LIMIT));

  always_ff @(posedge clk) begin
    if (en) begin
      overflow <= nan_s2 || out_of_range;
      if (nan_s2) begin
        y <= '0;
      end else if (out_of_range) begin
        y <= sign_s2 ? {1'b1, (WIDTH - 1)'(0)} : {1'b0, {(WIDTH - 1) {1'b1}}};
      end else begin
        y <= sign_s2 ? -$signed(magnitude_s2[WIDTH-1:0]) : $signed(magnitude_s2[WIDTH-1:0]);
      end
    end
  end

endmodule
