// =============================================================================
// slv_fp_atan2.sv : FP32 atan2 by pipelined CORDIC vectoring
// =============================================================================

// Both zero gives +-0, or +-pi when x is negative. An infinity counts as
// 2^128, so atan2(inf, inf) is pi / 4.
module slv_fp_atan2
  import slv_pkg::*;
  import slv_fp_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t y_in,
    input  fp32_t x_in,
    output fp32_t angle
);

  // Vector and angle in signed fixed point with 28 fraction bits
  localparam int unsigned FIXED_W = 32;
  localparam int unsigned POINT = 28;
  localparam int unsigned STEPS = 24;
  localparam int unsigned SHIFT_W = 5;
  localparam logic signed [FIXED_W-1:0] PI_FIXED = 32'sd843314857;

  // Entry i is round(atan(2^-i) * 2^28)
  localparam logic signed [FIXED_W-1:0] ATAN_TABLE[STEPS] = '{
      32'sd210828714,
      32'sd124459457,
      32'sd65760959,
      32'sd33381290,
      32'sd16755422,
      32'sd8385879,
      32'sd4193963,
      32'sd2097109,
      32'sd1048571,
      32'sd524287,
      32'sd262144,
      32'sd131072,
      32'sd65536,
      32'sd32768,
      32'sd16384,
      32'sd8192,
      32'sd4096,
      32'sd2048,
      32'sd1024,
      32'sd512,
      32'sd256,
      32'sd128,
      32'sd64,
      32'sd32
  };

  typedef struct packed {
    logic signed [FIXED_W-1:0] x;
    logic signed [FIXED_W-1:0] y;
    logic signed [FIXED_W-1:0] z;
    logic                      flip;
    logic                      sign;
    logic                      zero;
    logic                      nan;
  } cordic_state_t;

  // ---------------------------------------------------------------------------
  // Stage 1: unpack, align both magnitudes to the larger exponent
  // ---------------------------------------------------------------------------
  logic          [  EXP_W-1:0] exponent_x;
  logic          [  EXP_W-1:0] exponent_y;
  logic          [  SIG_W-1:0] sig_x;
  logic          [  SIG_W-1:0] sig_y;
  logic          [  EXP_W-1:0] exponent_max;
  logic          [  EXP_W-1:0] diff_x;
  logic          [  EXP_W-1:0] diff_y;
  logic          [SHIFT_W-1:0] shift_x;
  logic          [SHIFT_W-1:0] shift_y;
  cordic_state_t               start;

  assign exponent_x = x_in[30:23];
  assign exponent_y = y_in[30:23];
  assign sig_x = fp_is_zero(x_in) ? '0 : (fp_is_inf(x_in) ? {1'b1, 23'd0} : {1'b1, x_in[22:0]});
  assign sig_y = fp_is_zero(y_in) ? '0 : (fp_is_inf(y_in) ? {1'b1, 23'd0} : {1'b1, y_in[22:0]});
  assign exponent_max = (exponent_x > exponent_y) ? exponent_x : exponent_y;
  assign diff_x = exponent_max - exponent_x;
  assign diff_y = exponent_max - exponent_y;
  assign shift_x = (diff_x > 8'd31) ? 5'd31 : diff_x[SHIFT_W-1:0];
  assign shift_y = (diff_y > 8'd31) ? 5'd31 : diff_y[SHIFT_W-1:0];

  always_comb begin
    start.x = $signed({3'b000, sig_x, 5'd0} >> shift_x);
    start.y = $signed({3'b000, sig_y, 5'd0} >> shift_y);
    start.flip = x_in[31];
    start.z = x_in[31] ? PI_FIXED : '0;
    start.sign = y_in[31];
    start.zero = sig_x == '0 && sig_y == '0;
    start.nan = fp_is_nan(x_in) || fp_is_nan(y_in);
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 25: rotate towards the x axis
  // ---------------------------------------------------------------------------
  // A negative x is handled as pi - atan2(y, -x), so every rotation of a
  // flipped vector subtracts its angle.
  cordic_state_t state_q[STEPS+1];

  always_ff @(posedge clk) begin
    if (en) begin
      state_q[0] <= start;
    end
  end

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    cordic_state_t current;
    logic          clockwise;

    assign current   = state_q[step];
    assign clockwise = !current.y[FIXED_W-1];

    always_ff @(posedge clk) begin
      if (en) begin
        state_q[step+1] <= current;
        if (clockwise) begin
          state_q[step+1].x <= current.x + (current.y >>> step);
          state_q[step+1].y <= current.y - (current.x >>> step);
        end else begin
          state_q[step+1].x <= current.x - (current.y >>> step);
          state_q[step+1].y <= current.y + (current.x >>> step);
        end
        if (clockwise ^ current.flip) begin
          state_q[step+1].z <= current.z + ATAN_TABLE[step];
        end else begin
          state_q[step+1].z <= current.z - ATAN_TABLE[step];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 26: clamp to [0, pi]
  // ---------------------------------------------------------------------------
  // The vector itself is not needed after the last rotation
  /* verilator lint_off UNUSEDSIGNAL */
  cordic_state_t               last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [FIXED_W-1:0] magnitude_s26;
  logic                        sign_s26;
  logic                        nan_s26;

  assign last = state_q[STEPS];

  always_ff @(posedge clk) begin
    if (en) begin
      if (last.zero) begin
        magnitude_s26 <= last.flip ? PI_FIXED : '0;
      end else if (last.z < 0) begin
        magnitude_s26 <= '0;
      end else if (last.z > PI_FIXED) begin
        magnitude_s26 <= PI_FIXED;
      end else begin
        magnitude_s26 <= last.z;
      end
      sign_s26 <= last.sign;
      nan_s26  <= last.nan;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 27: normalize
  // ---------------------------------------------------------------------------
  fp_norm_t normalized;

  assign normalized = fp_normalize64({magnitude_s26, 32'd0});

  round_sig_t  round_sig_s27;
  wide_exp_t   exponent_s27;
  logic        sign_s27;
  fp_special_e special_s27;

  always_ff @(posedge clk) begin
    if (en) begin
      round_sig_s27 <= fp_round_sig64(normalized.value);
      exponent_s27  <= wide_exp_t'(EXP_BIAS + 63 - 32 - POINT) - wide_exp_t'(normalized.count);
      sign_s27      <= sign_s26;
      if (nan_s26) begin
        special_s27 <= FP_SPECIAL_NAN;
      end else if (magnitude_s26 == '0) begin
        special_s27 <= FP_SPECIAL_ZERO;
      end else begin
        special_s27 <= FP_SPECIAL_NONE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 28: round, pack
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (en) begin
      if (special_s27 == FP_SPECIAL_NONE) begin
        angle <= fp_round_pack(sign_s27, exponent_s27, round_sig_s27);
      end else begin
        angle <= fp_special_value(special_s27, sign_s27);
      end
    end
  end

endmodule
