// =============================================================================
// tb_slv_fp.sv : FP32 units against C reference arithmetic
// =============================================================================

module tb_slv_fp;

  import slv_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  import "DPI-C" function int unsigned fp_ref_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fp_ref_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned fp_ref_fma(
    input int unsigned a,
    input int unsigned b,
    input int unsigned c
  );
  import "DPI-C" function int unsigned fp_ref_recip(input int unsigned a);
  import "DPI-C" function int unsigned fp_ref_sqrt(input int unsigned a);
  import "DPI-C" function real fp_ref_atan2(
    input int unsigned y,
    input int unsigned x
  );
  import "DPI-C" function real fp_ref_log2(input int unsigned a);
  import "DPI-C" function real fp_ref_value(input int unsigned a);
  import "DPI-C" function longint fp_ref_to_fixed(
    input int unsigned a,
    input int int_w,
    input int frac_w,
    output int overflow
  );
  import "DPI-C" function int fp_ulp_distance(
    input int unsigned a,
    input int unsigned b
  );

  localparam int unsigned RANDOM_OPS = 100000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned HISTORY = RANDOM_OPS + 1024;
  localparam real ATAN2_LIMIT = 2.0e-6;
  localparam real LOG2_LIMIT = 1.0 / 32.0;
  localparam fp32_t PI_FLOAT = 32'h4049_0FDB;

  localparam int unsigned FIX_A_INT = 16;
  localparam int unsigned FIX_A_FRAC = 8;
  localparam int unsigned FIX_B_INT = 4;
  localparam int unsigned FIX_B_FRAC = 20;
  localparam int unsigned FIX_C_INT = 32;
  localparam int unsigned FIX_C_FRAC = 0;

  typedef struct packed {
    fp32_t add_a;
    fp32_t add_b;
    fp32_t mul_a;
    fp32_t mul_b;
    fp32_t fma_a;
    fp32_t fma_b;
    fp32_t fma_c;
    fp32_t recip_a;
    fp32_t sqrt_a;
    fp32_t atan_y;
    fp32_t atan_x;
    fp32_t fix_a;
    fp32_t log_a;
  } stimulus_t;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------
  logic                                   clk;
  logic                                   en;
  stimulus_t                              stimulus;

  fp32_t                                  add_y;
  fp32_t                                  mul_y;
  fp32_t                                  fma_y;
  fp32_t                                  recip_y;
  fp32_t                                  sqrt_y;
  fp32_t                                  atan_y;
  logic signed [FIX_A_INT+FIX_A_FRAC-1:0] fix_a_y;
  logic signed [FIX_B_INT+FIX_B_FRAC-1:0] fix_b_y;
  logic signed [FIX_C_INT+FIX_C_FRAC-1:0] fix_c_y;
  logic                                   fix_a_overflow;
  logic                                   fix_b_overflow;
  logic                                   fix_c_overflow;
  logic signed [                    16:0] log_y;

  slv_fp_add u_add (
      .clk(clk),
      .en (en),
      .a  (stimulus.add_a),
      .b  (stimulus.add_b),
      .y  (add_y)
  );

  slv_fp_mul u_mul (
      .clk(clk),
      .en (en),
      .a  (stimulus.mul_a),
      .b  (stimulus.mul_b),
      .y  (mul_y)
  );

  slv_fp_fma u_fma (
      .clk(clk),
      .en (en),
      .a  (stimulus.fma_a),
      .b  (stimulus.fma_b),
      .c  (stimulus.fma_c),
      .y  (fma_y)
  );

  slv_fp_recip u_recip (
      .clk(clk),
      .en (en),
      .a  (stimulus.recip_a),
      .y  (recip_y)
  );

  slv_fp_sqrt u_sqrt (
      .clk(clk),
      .en (en),
      .a  (stimulus.sqrt_a),
      .y  (sqrt_y)
  );

  slv_fp_atan2 u_atan2 (
      .clk  (clk),
      .en   (en),
      .y_in (stimulus.atan_y),
      .x_in (stimulus.atan_x),
      .angle(atan_y)
  );

  slv_fp_to_fixed #(
      .INT_W (FIX_A_INT),
      .FRAC_W(FIX_A_FRAC)
  ) u_fix_a (
      .clk     (clk),
      .en      (en),
      .a       (stimulus.fix_a),
      .y       (fix_a_y),
      .overflow(fix_a_overflow)
  );

  slv_fp_to_fixed #(
      .INT_W (FIX_B_INT),
      .FRAC_W(FIX_B_FRAC)
  ) u_fix_b (
      .clk     (clk),
      .en      (en),
      .a       (stimulus.fix_a),
      .y       (fix_b_y),
      .overflow(fix_b_overflow)
  );

  slv_fp_to_fixed #(
      .INT_W (FIX_C_INT),
      .FRAC_W(FIX_C_FRAC)
  ) u_fix_c (
      .clk     (clk),
      .en      (en),
      .a       (stimulus.fix_a),
      .y       (fix_c_y),
      .overflow(fix_c_overflow)
  );

  slv_fp_log2 u_log2 (
      .clk(clk),
      .en (en),
      .a  (stimulus.log_a),
      .y  (log_y)
  );

  // ---------------------------------------------------------------------------
  // Clock and watchdog
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle_count;

  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $error("FAIL: watchdog expired");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Operand generators
  // ---------------------------------------------------------------------------
  function automatic fp32_t special_value();
    case ($urandom_range(
        0, 13
    ))
      0: return 32'h0000_0000;
      1: return 32'h8000_0000;
      2: return 32'h7F80_0000;
      3: return 32'hFF80_0000;
      4: return 32'h7FC0_0000;
      5: return 32'hFF80_0001;
      6: return {1'($urandom), 8'd0, 23'($urandom)};
      7: return 32'h7F7F_FFFF;
      8: return 32'h0080_0000;
      9: return 32'h3F80_0000;
      10: return 32'hBF80_0000;
      11: return 32'h0080_0001;
      12: return 32'h4000_0000;
      default: return 32'h3F7F_FFFF;
    endcase
  endfunction

  // Few fraction bits make exact and halfway cases common
  function automatic logic [22:0] random_fraction();
    logic [22:0] fraction;
    fraction = 23'($urandom);
    case ($urandom_range(
        0, 3
    ))
      0: fraction = fraction & ~(23'h7F_FFFF >> $urandom_range(1, 12));
      1: fraction = {fraction[22:12], 12'd0};
      default: ;
    endcase
    return fraction;
  endfunction

  function automatic fp32_t random_value(int low_exp, int high_exp);
    if ($urandom_range(0, 19) == 0) begin
      return special_value();
    end
    return {1'($urandom), 8'($urandom_range(low_exp, high_exp)), random_fraction()};
  endfunction

  function automatic fp32_t positive(fp32_t value);
    return {1'b0, value[30:0]};
  endfunction

  function automatic stimulus_t random_stimulus();
    stimulus_t s;
    fp32_t     product;
    s.add_a = random_value(1, 254);
    case ($urandom_range(
        0, 5
    ))
      0: s.add_b = {~s.add_a[31], s.add_a[30:0]};
      1: s.add_b = {~s.add_a[31], s.add_a[30:0] ^ 31'($urandom_range(0, 7))};
      2: s.add_b = {1'($urandom), 8'(s.add_a[30:23] - 8'($urandom_range(0, 3))), random_fraction()};
      3:
      s.add_b = {1'($urandom), 8'(s.add_a[30:23] - 8'($urandom_range(20, 30))), random_fraction()};
      4: s.add_b = random_value(1, 254);
      default:
      s.add_b = random_value(
          int'(s.add_a[30:23]) > 40 ? int'(s.add_a[30:23]) - 40 : 1,
          int'(s.add_a[30:23]) < 214 ? int'(s.add_a[30:23]) + 40 : 254
      );
    endcase
    if (s.add_b[30:23] == 8'hFF && s.add_a[30:23] != 8'hFF) s.add_b[30:23] = 8'hFE;

    s.mul_a = random_value(1, 254);
    s.mul_b =
        random_value(($urandom_range(0, 1) != 0) ? 1 : 64, ($urandom_range(0, 1) != 0) ? 254 : 190);

    s.fma_a = random_value(40, 214);
    s.fma_b = random_value(40, 214);
    product = fp_ref_mul(s.fma_a, s.fma_b);
    case ($urandom_range(
        0, 4
    ))
      0: s.fma_c = {~product[31], product[30:0]};
      1: s.fma_c = {~product[31], product[30:0] ^ 31'($urandom_range(0, 255))};
      2:
      s.fma_c = {1'($urandom), 8'(product[30:23] - 8'($urandom_range(0, 30))), random_fraction()};
      3:
      s.fma_c = {1'($urandom), 8'(product[30:23] + 8'($urandom_range(0, 30))), random_fraction()};
      default: s.fma_c = random_value(1, 254);
    endcase
    if (s.fma_c[30:23] == 8'hFF && product[30:23] != 8'hFF) s.fma_c[30:23] = 8'hFE;
    if ($urandom_range(0, 7) == 0) begin
      s.fma_a = random_value(1, 254);
      s.fma_b = random_value(1, 254);
      s.fma_c = random_value(1, 254);
    end

    s.recip_a = random_value(1, 254);
    s.sqrt_a  = $urandom_range(0, 15) == 0 ? random_value(1, 254) : positive(random_value(1, 254));
    s.atan_y  = random_value(100, 154);
    s.atan_x  = random_value(100, 154);
    if ($urandom_range(0, 9) == 0) s.atan_y = random_value(1, 254);
    if ($urandom_range(0, 9) == 0) s.atan_x = random_value(1, 254);
    s.fix_a = random_value(100, 160);
    s.log_a = random_value(1, 254);
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  localparam int unsigned DIRECTED = 16;

  function automatic stimulus_t directed_stimulus(int unsigned index);
    stimulus_t s;
    s = random_stimulus();
    case (index)
      // exact halfway, ties to even
      0: begin
        s.add_a = 32'h3F80_0000;
        s.add_b = 32'h3380_0000;
        s.mul_a = 32'h3F80_0800;
        s.mul_b = 32'h3F80_0800;
        s.fma_a = 32'h3F80_0800;
        s.fma_b = 32'h3F80_0800;
        s.fma_c = 32'h0000_0000;
      end
      1: begin
        s.add_a = 32'h3F80_0001;
        s.add_b = 32'h3380_0000;
        s.mul_a = 32'h3FC0_0000;
        s.mul_b = 32'h3F80_0001;
        s.fma_a = 32'h3F80_0001;
        s.fma_b = 32'h3F80_0001;
        s.fma_c = 32'hBF80_0000;
      end
      // overflow to infinity
      2: begin
        s.add_a = 32'h7F7F_FFFF;
        s.add_b = 32'h7F7F_FFFF;
        s.mul_a = 32'h7F00_0000;
        s.mul_b = 32'h4000_0000;
        s.fma_a = 32'h7F7F_FFFF;
        s.fma_b = 32'h3F80_0001;
        s.fma_c = 32'h7F7F_FFFF;
      end
      // cancellation to +0
      3: begin
        s.add_a = 32'hC0A0_0000;
        s.add_b = 32'h40A0_0000;
        s.mul_a = 32'h0080_0000;
        s.mul_b = 32'h3F00_0000;
        s.fma_a = 32'h4040_0000;
        s.fma_b = 32'h4040_0000;
        s.fma_c = 32'hC110_0000;
      end
      // signed zeros
      4: begin
        s.add_a   = 32'h8000_0000;
        s.add_b   = 32'h8000_0000;
        s.mul_a   = 32'h8000_0000;
        s.mul_b   = 32'h4000_0000;
        s.fma_a   = 32'h8000_0000;
        s.fma_b   = 32'h4000_0000;
        s.fma_c   = 32'h8000_0000;
        s.recip_a = 32'h8000_0000;
        s.sqrt_a  = 32'h8000_0000;
        s.atan_y  = 32'h8000_0000;
        s.atan_x  = 32'h8000_0000;
      end
      // subnormal operands
      5: begin
        s.add_a   = 32'h0000_0001;
        s.add_b   = 32'h8040_0000;
        s.mul_a   = 32'h0040_0000;
        s.mul_b   = 32'h7F00_0000;
        s.fma_a   = 32'h0040_0000;
        s.fma_b   = 32'h7F00_0000;
        s.fma_c   = 32'h3F80_0000;
        s.recip_a = 32'h0040_0000;
        s.sqrt_a  = 32'h0000_0100;
        s.atan_y  = 32'h0000_0100;
        s.atan_x  = 32'h3F80_0000;
        s.fix_a   = 32'h8000_0001;
      end
      // infinities
      6: begin
        s.add_a   = 32'h7F80_0000;
        s.add_b   = 32'hFF80_0000;
        s.mul_a   = 32'h7F80_0000;
        s.mul_b   = 32'h0000_0000;
        s.fma_a   = 32'h7F80_0000;
        s.fma_b   = 32'h3F80_0000;
        s.fma_c   = 32'hFF80_0000;
        s.recip_a = 32'hFF80_0000;
        s.sqrt_a  = 32'h7F80_0000;
        s.atan_y  = 32'h7F80_0000;
        s.atan_x  = 32'hFF80_0000;
        s.fix_a   = 32'hFF80_0000;
        s.log_a   = 32'h7F80_0000;
      end
      // NaN
      7: begin
        s.add_a   = 32'h7FC0_0000;
        s.mul_b   = 32'hFFC0_0001;
        s.fma_c   = 32'h7F80_0001;
        s.recip_a = 32'h7FC0_0000;
        s.sqrt_a  = 32'hBF80_0000;
        s.atan_x  = 32'h7FC0_0000;
        s.fix_a   = 32'h7FC0_0000;
        s.log_a   = 32'h0000_0000;
      end
      // underflow to zero, smallest normal
      8: begin
        s.mul_a   = 32'h0080_0000;
        s.mul_b   = 32'h3F7F_FFFF;
        s.recip_a = 32'h7F00_0000;
        s.sqrt_a  = 32'h0080_0000;
        s.fma_a   = 32'h0080_0000;
        s.fma_b   = 32'h3F00_0000;
        s.fma_c   = 32'h0080_0000;
        s.fix_a   = 32'h3F00_0000;
      end
      // exact results
      9: begin
        s.recip_a = 32'h4080_0000;
        s.sqrt_a  = 32'h4180_0000;
        s.atan_y  = 32'h3F80_0000;
        s.atan_x  = 32'h3F80_0000;
        s.fix_a   = 32'hBFC0_0000;
        s.log_a   = 32'h4100_0000;
      end
      // halfway conversions and saturation edges
      10: begin
        s.fix_a  = 32'h4700_0000;
        s.atan_y = 32'h0000_0000;
        s.atan_x = 32'hBF80_0000;
      end
      11: begin
        s.fix_a  = 32'hC700_0000;
        s.atan_y = 32'h8000_0000;
        s.atan_x = 32'hBF80_0000;
      end
      12: begin
        s.fix_a   = 32'h46FF_FFFF;
        s.recip_a = 32'h7F7F_FFFF;
        s.atan_y  = 32'h3F80_0000;
        s.atan_x  = 32'h0000_0000;
      end
      13: begin
        s.fix_a   = 32'h3B80_0000;
        s.recip_a = 32'h0080_0000;
        s.atan_y  = 32'hBF80_0000;
        s.atan_x  = 32'hBF80_0000;
      end
      14: begin
        s.fix_a  = 32'h3BC0_0000;
        s.sqrt_a = 32'h7F7F_FFFF;
      end
      default: begin
        s.fix_a  = 32'hBBC0_0000;
        s.sqrt_a = 32'h3F80_0001;
      end
    endcase
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  stimulus_t   history          [HISTORY];
  int unsigned errors;
  int unsigned checks           [string];
  int unsigned boundary_flushes;
  real         atan2_worst;
  real         log2_worst;
  int          recip_worst;
  int          sqrt_worst;

  function automatic logic is_nan(fp32_t value);
    return value[30:23] == 8'hFF && value[22:0] != '0;
  endfunction

  // A value within half an ulp of the smallest normal may flush in the unit
  function automatic logic flush_boundary(fp32_t got, fp32_t expected);
    return got == {expected[31], 31'd0} && expected[30:0] == 31'h0080_0000;
  endfunction

  task automatic fail(string unit, string detail);
    errors++;
    if (errors <= 20) $display("ERROR %s: %s", unit, detail);
  endtask

  task automatic check_exact(string unit, fp32_t got, fp32_t expected, string operands);
    checks[unit]++;
    if (is_nan(expected)) begin
      if (!is_nan(got)) fail(unit, $sformatf("%s got %h expected NaN", operands, got));
    end else if (got != expected) begin
      if (flush_boundary(got, expected)) begin
        boundary_flushes++;
      end else begin
        fail(unit, $sformatf("%s got %h expected %h", operands, got, expected));
      end
    end
  endtask

  task automatic check_ulp(string unit, fp32_t got, fp32_t expected, string operands,
                           inout int worst);
    int distance;
    checks[unit]++;
    if (is_nan(expected)) begin
      if (!is_nan(got)) fail(unit, $sformatf("%s got %h expected NaN", operands, got));
      return;
    end
    if (flush_boundary(got, expected)) begin
      boundary_flushes++;
      return;
    end
    distance = fp_ulp_distance(got, expected);
    if (expected[30:23] == 8'hFF || expected[30:23] == 8'h00) begin
      if (got != expected) fail(unit, $sformatf("%s got %h expected %h", operands, got, expected));
    end else if (distance > 2 || got[31] != expected[31]) begin
      fail(unit, $sformatf("%s got %h expected %h (%0d ulp)", operands, got, expected, distance));
    end
    if (distance > worst && expected[30:23] != 8'h00) worst = distance;
  endtask

  task automatic check_fixed(string unit, longint got, logic got_overflow, fp32_t a, int int_w,
                             int frac_w);
    longint expected;
    int     expected_overflow;
    expected = fp_ref_to_fixed(a, int_w, frac_w, expected_overflow);
    checks[unit]++;
    if (got != expected || got_overflow != expected_overflow[0]) begin
      fail(unit, $sformatf(
           "a=%h got %0d/%0b expected %0d/%0b", a, got, got_overflow, expected, expected_overflow));
    end
  endtask

  task automatic check_atan2(stimulus_t s);
    real reference;
    real difference;
    checks["atan2"]++;
    reference = fp_ref_atan2(s.atan_y, s.atan_x);
    if (is_nan(s.atan_y) || is_nan(s.atan_x)) begin
      if (!is_nan(atan_y)) fail("atan2", $sformatf("y=%h x=%h expected NaN", s.atan_y, s.atan_x));
      return;
    end
    difference = fp_ref_value(atan_y) - reference;
    if (difference < 0.0) difference = -difference;
    if (difference > atan2_worst) atan2_worst = difference;
    if (difference > ATAN2_LIMIT || atan_y[30:0] > PI_FLOAT[30:0] ||
        (atan_y[31] != s.atan_y[31])) begin
      fail("atan2", $sformatf(
           "y=%h x=%h got %h (%g) expected %g",
           s.atan_y,
           s.atan_x,
           atan_y,
           fp_ref_value(
               atan_y
           ),
           reference
           ));
    end
  endtask

  task automatic check_log2(stimulus_t s);
    real difference;
    checks["log2"]++;
    if (s.log_a[30:23] == 8'h00) begin
      if (log_y != 17'sh1_0000) fail("log2", $sformatf("a=%h got %h for zero", s.log_a, log_y));
    end else if (s.log_a[30:23] == 8'hFF) begin
      if (log_y != 17'sh0_FFFF) fail("log2", $sformatf("a=%h got %h for inf", s.log_a, log_y));
    end else begin
      difference = real'(log_y) / 256.0 - fp_ref_log2(s.log_a);
      if (difference < 0.0) difference = -difference;
      if (difference > log2_worst) log2_worst = difference;
      if (difference > LOG2_LIMIT) begin
        fail("log2", $sformatf("a=%h got %0d expected %g", s.log_a, log_y, fp_ref_log2(s.log_a)));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence: operands change every cycle, the enable is random
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_LATENCY = FP_ATAN2_LATENCY > FP_SQRT_LATENCY ?
      FP_ATAN2_LATENCY : FP_SQRT_LATENCY;

  int unsigned enabled_edges;
  int unsigned issued;
  logic        en_at_edge;
  fp32_t       held          [6];
  int unsigned stall_checks;

  initial begin
    int unsigned seed;
    errors = 0;
    boundary_flushes = 0;
    atan2_worst = 0.0;
    log2_worst = 0.0;
    recip_worst = 0;
    sqrt_worst = 0;
    cycle_count = 0;
    enabled_edges = 0;
    issued = 0;
    stall_checks = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));

    en = 1'b0;
    stimulus = random_stimulus();
    @(negedge clk);

    while (enabled_edges < RANDOM_OPS + MAX_LATENCY) begin
      // Drive the next operands and enable
      if (issued < DIRECTED) begin
        stimulus = directed_stimulus(issued);
      end else begin
        stimulus = random_stimulus();
      end
      en = (issued < 64) ? 1'b1 : ($urandom_range(0, 3) != 0);
      if (en) begin
        history[enabled_edges+1] = stimulus;
        issued++;
      end
      en_at_edge = en;
      held = '{add_y, mul_y, fma_y, recip_y, sqrt_y, atan_y};
      @(negedge clk);

      if (en_at_edge) begin
        enabled_edges++;
        if (enabled_edges >= FP_ADD_LATENCY) begin
          stimulus_t s;
          s = history[enabled_edges-FP_ADD_LATENCY+1];
          check_exact("add", add_y, fp_ref_add(s.add_a, s.add_b), $sformatf(
                      "a=%h b=%h", s.add_a, s.add_b));
        end
        if (enabled_edges >= FP_MUL_LATENCY) begin
          stimulus_t s;
          s = history[enabled_edges-FP_MUL_LATENCY+1];
          check_exact("mul", mul_y, fp_ref_mul(s.mul_a, s.mul_b), $sformatf(
                      "a=%h b=%h", s.mul_a, s.mul_b));
        end
        if (enabled_edges >= FP_FMA_LATENCY) begin
          stimulus_t s;
          s = history[enabled_edges-FP_FMA_LATENCY+1];
          check_exact("fma", fma_y, fp_ref_fma(s.fma_a, s.fma_b, s.fma_c), $sformatf(
                      "a=%h b=%h c=%h", s.fma_a, s.fma_b, s.fma_c));
        end
        if (enabled_edges >= FP_RECIP_LATENCY) begin
          stimulus_t s;
          s = history[enabled_edges-FP_RECIP_LATENCY+1];
          check_ulp("recip", recip_y, fp_ref_recip(s.recip_a), $sformatf("a=%h", s.recip_a),
                    recip_worst);
        end
        if (enabled_edges >= FP_SQRT_LATENCY) begin
          stimulus_t s;
          s = history[enabled_edges-FP_SQRT_LATENCY+1];
          check_ulp("sqrt", sqrt_y, fp_ref_sqrt(s.sqrt_a), $sformatf("a=%h", s.sqrt_a), sqrt_worst);
        end
        if (enabled_edges >= FP_ATAN2_LATENCY) begin
          check_atan2(history[enabled_edges-FP_ATAN2_LATENCY+1]);
        end
        if (enabled_edges >= FP_TO_FIXED_LATENCY) begin
          stimulus_t s;
          s = history[enabled_edges-FP_TO_FIXED_LATENCY+1];
          check_fixed("to_fixed 16.8", longint'(fix_a_y), fix_a_overflow, s.fix_a, FIX_A_INT,
                      FIX_A_FRAC);
          check_fixed("to_fixed 4.20", longint'(fix_b_y), fix_b_overflow, s.fix_a, FIX_B_INT,
                      FIX_B_FRAC);
          check_fixed("to_fixed 32.0", longint'(fix_c_y), fix_c_overflow, s.fix_a, FIX_C_INT,
                      FIX_C_FRAC);
        end
        if (enabled_edges >= FP_LOG2_LATENCY) begin
          check_log2(history[enabled_edges-FP_LOG2_LATENCY+1]);
        end
      end else if (enabled_edges >= MAX_LATENCY) begin
        // A low enable holds every stage
        stall_checks++;
        if (held[0] != add_y || held[1] != mul_y || held[2] != fma_y || held[3] != recip_y ||
            held[4] != sqrt_y || held[5] != atan_y) begin
          fail("enable", "an output changed while the enable was low");
        end
      end
    end

    foreach (checks[unit]) $display("  %s: %0d results checked", unit, checks[unit]);
    $display("  worst recip %0d ulp, sqrt %0d ulp, atan2 %e rad, log2 %f", recip_worst, sqrt_worst,
             atan2_worst, log2_worst);
    $display("  smallest-normal flushes accepted: %0d, stalled cycles checked: %0d",
             boundary_flushes, stall_checks);
    if (errors == 0) begin
      $display("PASS: tb_slv_fp");
    end else begin
      $error("FAIL: tb_slv_fp, %0d errors", errors);
    end
    $finish;
  end

endmodule
