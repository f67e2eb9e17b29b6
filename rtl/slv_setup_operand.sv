// =============================================================================
// slv_setup_operand.sv : operand selection for the setup multiply-add
// =============================================================================

module slv_setup_operand
  import slv_pkg::*;
(
    input logic      clk,
    input slv_cfg_t  cdc_setup_active,
    input slv_pose_t setup_head_pose,

    // Instruction fields in the read stage
    input logic               setup_operand_valid_s1,
    input logic [LAYER_W-1:0] setup_operand_layer_s1,
    input logic               setup_operand_eye_s1,

    // Instruction fields in the operand stage
    input logic                                setup_operand_valid_s2,
    input logic                                setup_operand_a_cfg_s2,
    input logic                                setup_operand_a_neg_s2,
    input logic              [SETUP_REG_W-1:0] setup_operand_a_index_s2,
    input logic                                setup_operand_b_const_s2,
    input logic              [SETUP_REG_W-1:0] setup_operand_b_index_s2,
    input slv_setup_c_kind_e                   setup_operand_c_kind_s2,
    input logic                                setup_operand_c_neg_s2,
    input logic              [SETUP_REG_W-1:0] setup_operand_c_index_s2,

    // Register file words, operand stage
    input fp32_t regs_operand_a_s2,
    input fp32_t regs_operand_b_s2,
    input fp32_t regs_operand_c_s2,

    // Multiply-add inputs
    output fp32_t operand_fma_a_s3,
    output fp32_t operand_fma_b_s3,
    output fp32_t operand_fma_c_s3
);

  // ---------------------------------------------------------------------------
  // Layer and eye fields of the instruction in the read stage
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 cylinder;
    slv_pose_t            pose;
    fp32_t                size_a;
    fp32_t                size_b;
    fp32_t                size_c;
    logic [TEX_DIM_W-1:0] tex_width;
    logic [TEX_DIM_W-1:0] tex_height;
  } layer_fields_t;

  layer_fields_t layer_fields_s1;
  layer_fields_t layer_fields_s2;
  slv_vec3_t     eye_position_s2;

  assign layer_fields_s1.cylinder   = cdc_setup_active.layer[setup_operand_layer_s1].cylinder;
  assign layer_fields_s1.pose       = cdc_setup_active.layer[setup_operand_layer_s1].pose;
  assign layer_fields_s1.size_a     = cdc_setup_active.layer[setup_operand_layer_s1].size_a;
  assign layer_fields_s1.size_b     = cdc_setup_active.layer[setup_operand_layer_s1].size_b;
  assign layer_fields_s1.size_c     = cdc_setup_active.layer[setup_operand_layer_s1].size_c;
  assign layer_fields_s1.tex_width  = cdc_setup_active.layer[setup_operand_layer_s1].tex_width;
  assign layer_fields_s1.tex_height = cdc_setup_active.layer[setup_operand_layer_s1].tex_height;

  always_ff @(posedge clk) begin
    if (setup_operand_valid_s1) begin
      layer_fields_s2 <= layer_fields_s1;
      eye_position_s2 <= cdc_setup_active.general.eye_position[setup_operand_eye_s1];
    end
  end

  // ---------------------------------------------------------------------------
  // Texture size to FP32, exact for every 13-bit value
  // ---------------------------------------------------------------------------
  function automatic fp32_t size_to_fp32(logic [TEX_DIM_W-1:0] size);
    fp32_t       result;
    int unsigned top;
    top = 0;
    for (int unsigned bit_index = 0; bit_index < TEX_DIM_W; bit_index++) begin
      if (size[bit_index]) begin
        top = bit_index;
      end
    end
    result = '0;
    if (size != '0) begin
      result[30:23] = 8'(127 + top);
      result[22:0]  = 23'(32'(size) << (23 - top));
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Reciprocal seeds of both sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned SEED_EXP_LIMIT = 253;

  logic  [SETUP_SEED_FRACTION_W-1:0] seed_fraction_a;
  logic  [SETUP_SEED_FRACTION_W-1:0] seed_fraction_b;
  fp32_t                             seed_a;
  fp32_t                             seed_b;

  slv_setup_seed u_seed_a (
      .seed_index   (layer_fields_s2.size_a[22-:SETUP_SEED_INDEX_W]),
      .seed_fraction(seed_fraction_a)
  );

  slv_setup_seed u_seed_b (
      .seed_index   (layer_fields_s2.size_b[22-:SETUP_SEED_INDEX_W]),
      .seed_fraction(seed_fraction_b)
  );

  function automatic fp32_t seed_value(logic sign, logic [7:0] exponent,
                                       logic [SETUP_SEED_FRACTION_W-1:0] fraction);
    fp32_t result;
    result = '0;
    if (32'(exponent) < SEED_EXP_LIMIT) begin
      result[31]    = sign;
      result[30:23] = 8'(SEED_EXP_LIMIT - 32'(exponent));
      result[22-:SETUP_SEED_FRACTION_W] = fraction;
    end
    return result;
  endfunction

  assign seed_a = seed_value(
      layer_fields_s2.size_a[31], layer_fields_s2.size_a[30:23], seed_fraction_a
  );
  assign seed_b = seed_value(
      layer_fields_s2.size_b[31], layer_fields_s2.size_b[30:23], seed_fraction_b
  );

  // ---------------------------------------------------------------------------
  // Operand A: register or configuration
  // ---------------------------------------------------------------------------
  fp32_t width_fp32;
  fp32_t height_fp32;
  fp32_t config_a;
  fp32_t operand_a;

  assign width_fp32  = size_to_fp32(layer_fields_s2.tex_width);
  assign height_fp32 = size_to_fp32(layer_fields_s2.tex_height);

  always_comb begin
    unique case (32'(setup_operand_a_index_s2))
      SETUP_CFG_QX: config_a = layer_fields_s2.pose.orientation.x;
      SETUP_CFG_QY: config_a = layer_fields_s2.pose.orientation.y;
      SETUP_CFG_QZ: config_a = layer_fields_s2.pose.orientation.z;
      SETUP_CFG_QW: config_a = layer_fields_s2.pose.orientation.w;
      SETUP_CFG_PX: config_a = layer_fields_s2.pose.position.x;
      SETUP_CFG_PY: config_a = layer_fields_s2.pose.position.y;
      SETUP_CFG_PZ: config_a = layer_fields_s2.pose.position.z;
      SETUP_CFG_SIZE_A: config_a = layer_fields_s2.size_a;
      SETUP_CFG_SIZE_B: config_a = layer_fields_s2.size_b;
      SETUP_CFG_ASPECT_OR_ONE:
      config_a = layer_fields_s2.cylinder ? layer_fields_s2.size_c : FP32_ONE;
      SETUP_CFG_W0_OR_ONE: config_a = layer_fields_s2.cylinder ? FP32_ONE : width_fp32;
      SETUP_CFG_W0_IF_QUAD: config_a = layer_fields_s2.cylinder ? FP32_ZERO : width_fp32;
      SETUP_CFG_H0: config_a = height_fp32;
      SETUP_CFG_SEED_A: config_a = seed_a;
      SETUP_CFG_SEED_B: config_a = seed_b;
      SETUP_CFG_EYE_PX: config_a = eye_position_s2.x;
      SETUP_CFG_EYE_PY: config_a = eye_position_s2.y;
      SETUP_CFG_EYE_PZ: config_a = eye_position_s2.z;
      SETUP_CFG_HEAD_QX: config_a = setup_head_pose.orientation.x;
      SETUP_CFG_HEAD_QY: config_a = setup_head_pose.orientation.y;
      SETUP_CFG_HEAD_QZ: config_a = setup_head_pose.orientation.z;
      SETUP_CFG_HEAD_QW: config_a = setup_head_pose.orientation.w;
      default: config_a = FP32_ZERO;
    endcase
  end

  always_comb begin
    operand_a     = setup_operand_a_cfg_s2 ? config_a : regs_operand_a_s2;
    operand_a[31] = operand_a[31] ^ setup_operand_a_neg_s2;
  end

  // ---------------------------------------------------------------------------
  // Constants shared by operands B and C
  // ---------------------------------------------------------------------------
  function automatic fp32_t constant_value(logic [SETUP_REG_W-1:0] index, logic cylinder);
    unique case (32'(index))
      SETUP_CONST_ZERO:     return FP32_ZERO;
      SETUP_CONST_ONE:      return FP32_ONE;
      SETUP_CONST_TWO:      return FP32_TWO;
      SETUP_CONST_HALF:     return FP32_HALF;
      SETUP_CONST_CYLINDER: return cylinder ? FP32_ONE : FP32_ZERO;
      SETUP_CONST_QUAD:     return cylinder ? FP32_ZERO : FP32_ONE;
      default:              return FP32_ZERO;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Operands B and C
  // ---------------------------------------------------------------------------
  fp32_t operand_b;
  fp32_t operand_c;

  assign operand_b = setup_operand_b_const_s2 ? constant_value(
      setup_operand_b_index_s2, layer_fields_s2.cylinder
  ) : regs_operand_b_s2;

  always_comb begin
    unique case (setup_operand_c_kind_s2)
      SETUP_C_CONST: operand_c = constant_value(setup_operand_c_index_s2, layer_fields_s2.cylinder);
      SETUP_C_POSE: begin
        unique case (setup_operand_c_index_s2[1:0])
          2'd0:    operand_c = setup_head_pose.position.x;
          2'd1:    operand_c = setup_head_pose.position.y;
          default: operand_c = setup_head_pose.position.z;
        endcase
      end
      default: operand_c = regs_operand_c_s2;
    endcase
    operand_c[31] = operand_c[31] ^ setup_operand_c_neg_s2;
  end

  // ---------------------------------------------------------------------------
  // Multiply-add input registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (setup_operand_valid_s2) begin
      operand_fma_a_s3 <= operand_a;
      operand_fma_b_s3 <= operand_b;
      operand_fma_c_s3 <= operand_c;
    end
  end

endmodule
