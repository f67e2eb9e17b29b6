// =============================================================================
// slv_fp_sqrt.sv : FP32 square root, two root bits per stage
// =============================================================================

module slv_fp_sqrt
  import slv_pkg::*;
  import slv_fp_pkg::*;
(
    input  logic  clk,
    input  logic  en,
    input  fp32_t a,
    output fp32_t y
);

  // 24 significand bits and a guard bit, the remainder gives the sticky bit.
  // Two root bits per stage, so the root carries one leading zero.
  localparam int unsigned ROOT_W = SIG_W + 2;
  // Upper radicand bits with two leading zeros, those below hold zeros
  localparam int unsigned RADICAND_W = SIG_W + 4;
  localparam int unsigned REMAINDER_W = ROOT_W + 4;
  localparam int unsigned STEPS = ROOT_W / 2;

  typedef struct packed {
    logic [RADICAND_W-1:0]  radicand;
    logic [REMAINDER_W-1:0] remainder;
    logic [ROOT_W-1:0]      root;
    wide_exp_t              exponent;
    logic                   sign;
    fp_special_e            special;
  } sqrt_state_t;

  // Restoring radix-4 step on the next four radicand bits: the new digit d is
  // the largest with 16 r + bits - d (8 q + d) >= 0, all three trials at once.
  function automatic sqrt_state_t sqrt_step(sqrt_state_t state);
    sqrt_state_t                   result;
    logic        [REMAINDER_W-1:0] shifted;
    logic        [  REMAINDER_W:0] root_8;
    logic        [  REMAINDER_W:0] root_16;
    logic        [  REMAINDER_W:0] trial1;
    logic        [  REMAINDER_W:0] trial2;
    logic        [  REMAINDER_W:0] trial3;
    result = state;
    shifted = {state.remainder[REMAINDER_W-5:0], state.radicand[RADICAND_W-1-:4]};
    root_8 = (REMAINDER_W + 1)'({state.root, 3'd0});
    root_16 = (REMAINDER_W + 1)'({state.root, 4'd0});
    trial1 = {1'b0, shifted} - root_8 - (REMAINDER_W + 1)'(1);
    trial2 = {1'b0, shifted} - root_16 - (REMAINDER_W + 1)'(4);
    trial3 = {1'b0, shifted} - root_16 - root_8 - (REMAINDER_W + 1)'(9);
    result.radicand = {state.radicand[RADICAND_W-5:0], 4'd0};
    if (!trial3[REMAINDER_W]) begin
      result.remainder = trial3[REMAINDER_W-1:0];
      result.root = {state.root[ROOT_W-3:0], 2'd3};
    end else if (!trial2[REMAINDER_W]) begin
      result.remainder = trial2[REMAINDER_W-1:0];
      result.root = {state.root[ROOT_W-3:0], 2'd2};
    end else if (!trial1[REMAINDER_W]) begin
      result.remainder = trial1[REMAINDER_W-1:0];
      result.root = {state.root[ROOT_W-3:0], 2'd1};
    end else begin
      result.remainder = shifted;
      result.root = {state.root[ROOT_W-3:0], 2'd0};
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: unpack, special cases, first step
  // ---------------------------------------------------------------------------
  sqrt_state_t start;

  always_comb begin
    start = '0;
    start.sign = a[31];
    // An odd unbiased exponent (even biased) moves one bit into the radicand
    start.radicand = a[23] ? {3'b000, 1'b1, a[22:0], 1'b0} : {2'b00, 1'b1, a[22:0], 2'b00};
    start.exponent = wide_exp_t'((9'(a[30:23]) + 9'(EXP_BIAS)) >> 1);
    if (fp_is_nan(a) || (a[31] && !fp_is_zero(a))) begin
      start.special = FP_SPECIAL_NAN;
    end else if (fp_is_zero(a)) begin
      start.special = FP_SPECIAL_ZERO;
    end else if (fp_is_inf(a)) begin
      start.special = FP_SPECIAL_INF;
    end else begin
      start.special = FP_SPECIAL_NONE;
    end
  end

  sqrt_state_t state_q[STEPS];

  always_ff @(posedge clk) begin
    if (en) begin
      state_q[0] <= sqrt_step(start);
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 to 13: remaining steps
  // ---------------------------------------------------------------------------
  for (genvar step = 1; step < STEPS; step++) begin : g_step
    always_ff @(posedge clk) begin
      if (en) begin
        state_q[step] <= sqrt_step(state_q[step-1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 14: round, pack
  // ---------------------------------------------------------------------------
  // The radicand is used up by the last step
  /* verilator lint_off UNUSEDSIGNAL */
  sqrt_state_t last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last = state_q[STEPS-1];

  always_ff @(posedge clk) begin
    if (en) begin
      if (last.special == FP_SPECIAL_NONE) begin
        y <= fp_round_pack(1'b0, last.exponent, {last.root[ROOT_W-2:0], last.remainder != '0});
      end else begin
        y <= fp_special_value(last.special, last.sign);
      end
    end
  end

endmodule
