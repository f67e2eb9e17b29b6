// =============================================================================
// slv_setup.sv : slice setup on one pipelined FP32 multiply-add
// =============================================================================

module slv_setup
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input logic     clk,
    input logic     rst_n,
    input slv_cfg_t cdc_setup_active,

    // Frame control
    input  logic                    frame_setup_frame_start,
    output logic                    setup_frame_frame_done,
    input  logic                    frame_setup_slice_start,
    input  logic      [SLICE_W-1:0] frame_setup_slice_index,
    input  logic                    frame_setup_slice_bank,
    input  slv_pose_t               frame_setup_slice_pose,
    output logic                    setup_frame_slice_done,

    // Transform table writes, to one eye or both
    output logic                     setup_table_write,
    output logic                     setup_table_eye,
    output logic                     setup_table_both,
    output logic                     setup_table_bank,
    output logic  [     LAYER_W-1:0] setup_table_layer,
    output logic  [TABLE_WORD_W-1:0] setup_table_word,
    output fp32_t                    setup_table_data,

    // Transforms of one eye complete for a slice
    output logic [   EYES-1:0] setup_eye_ready,
    output logic [SLICE_W-1:0] setup_eye_slice,
    output logic               setup_eye_bank
);

  // Register file: fixed block of 32 words, 17 words a layer and 32 temporaries,
  // the same rule as the program generator.
  localparam int unsigned REG_NEED = 64 + 17 * MAX_LAYERS;
  localparam int unsigned REG_DEPTH = 1 << $clog2(REG_NEED);
  localparam int unsigned REG_ADDR_W = $clog2(REG_DEPTH);
  localparam int unsigned WRITE_DELAY = SETUP_OPERAND_STAGES + FP_FMA_LATENCY;

  typedef enum logic [1:0] {
    SETUP_IDLE  = 2'd0,
    SETUP_ISSUE = 2'd1,
    SETUP_DRAIN = 2'd2
  } setup_state_e;

  // Result routing that travels beside the multiply-add
  typedef struct packed {
    logic                    last;
    logic                    eye;
    logic [LAYER_W-1:0]      layer;
    logic                    reg_write;
    logic [SETUP_REG_W-1:0]  reg_index;
    logic                    table_write;
    logic                    table_both;
    logic [TABLE_WORD_W-1:0] table_word;
    logic                    eye_done;
  } result_route_t;

  // Operand fields of the instruction in the operand stage
  typedef struct packed {
    logic                   valid;
    logic                   a_cfg;
    logic                   a_neg;
    logic [SETUP_REG_W-1:0] a_index;
    logic                   b_const;
    logic [SETUP_REG_W-1:0] b_index;
    slv_setup_c_kind_e      c_kind;
    logic                   c_neg;
    logic [SETUP_REG_W-1:0] c_index;
  } operand_fields_t;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  setup_state_e                      state_q;
  logic                              program_slice_q;
  logic             [SETUP_PC_W-1:0] pc_q;
  logic             [   SLICE_W-1:0] slice_index_q;
  logic                              slice_bank_q;
  slv_pose_t                         head_pose_q;
  slv_setup_instr_t                  program_instr;
  logic                              start_frame;
  logic                              start_slice;
  logic                              issue;
  logic                              retire_last;
  logic                              retire_done;

  assign start_frame = (state_q == SETUP_IDLE) && frame_setup_frame_start;
  assign start_slice = (state_q == SETUP_IDLE) && !frame_setup_frame_start && frame_setup_slice_start;
  assign issue = (state_q == SETUP_ISSUE);

  slv_setup_program #(
      .MAX_LAYERS(MAX_LAYERS)
  ) u_program (
      .setup_program_slice(program_slice_q),
      .setup_program_pc   (pc_q),
      .program_setup_instr(program_instr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= SETUP_IDLE;
      program_slice_q <= 1'b0;
      pc_q            <= '0;
    end else begin
      unique case (state_q)
        SETUP_IDLE: begin
          if (start_frame || start_slice) begin
            state_q         <= SETUP_ISSUE;
            program_slice_q <= start_slice;
            pc_q            <= '0;
          end
        end
        SETUP_ISSUE: begin
          pc_q <= pc_q + 1'b1;
          if (program_instr.last) begin
            state_q <= SETUP_DRAIN;
          end
        end
        SETUP_DRAIN: begin
          if (retire_done) begin
            state_q <= SETUP_IDLE;
          end
        end
        default: state_q <= SETUP_IDLE;
      endcase
    end
  end

  // Slice being set up
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_index_q <= '0;
      slice_bank_q  <= 1'b0;
    end else if (start_slice) begin
      slice_index_q <= frame_setup_slice_index;
      slice_bank_q  <= frame_setup_slice_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (start_slice) begin
      head_pose_q <= frame_setup_slice_pose;
    end
  end

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  slv_setup_instr_t                   instr_s1;
  operand_fields_t                    instr_s2;
  logic                               head_locked_s1;
  logic             [SETUP_REG_W-1:0] read_b_index_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instr_s1 <= '0;
      instr_s2 <= '0;
    end else begin
      instr_s1         <= program_instr;
      instr_s1.valid   <= issue && program_instr.valid;
      instr_s2.valid   <= instr_s1.valid;
      instr_s2.a_cfg   <= instr_s1.a_cfg;
      instr_s2.a_neg   <= instr_s1.a_neg;
      instr_s2.a_index <= instr_s1.a_index;
      instr_s2.b_const <= instr_s1.b_const;
      instr_s2.b_index <= instr_s1.b_index;
      instr_s2.c_kind  <= instr_s1.c_kind;
      instr_s2.c_neg   <= instr_s1.c_neg;
      instr_s2.c_index <= instr_s1.c_index;
    end
  end

  // Head-locked layers take the identity and the eyes' head positions in place
  // of the head rotation and the eyes' world positions
  assign head_locked_s1 = cdc_setup_active.layer[instr_s1.layer].head_locked;

  always_comb begin
    read_b_index_s1 = instr_s1.b_index;
    read_b_index_s1[SETUP_ALT_BIT] = instr_s1.b_index[SETUP_ALT_BIT] |
        (instr_s1.b_alt & head_locked_s1);
  end

  // ---------------------------------------------------------------------------
  // Register file, one copy per operand
  // ---------------------------------------------------------------------------
  logic                           result_write;
  logic          [REG_ADDR_W-1:0] result_index;
  fp32_t                          fma_result;
  fp32_t                          regs_operand_a_s2;
  fp32_t                          regs_operand_b_s2;
  fp32_t                          regs_operand_c_s2;
  result_route_t                  route_wb;
  logic                           route_valid_wb;

  assign result_write = route_valid_wb && route_wb.reg_write;
  assign result_index = REG_ADDR_W'(route_wb.reg_index);

  slv_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(REG_DEPTH)
  ) u_regs_a (
      .clk    (clk),
      .wr_en  (result_write),
      .wr_addr(result_index),
      .wr_data(fma_result),
      .rd_en  (instr_s1.valid && !instr_s1.a_cfg),
      .rd_addr(REG_ADDR_W'(instr_s1.a_index)),
      .rd_data(regs_operand_a_s2)
  );

  slv_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(REG_DEPTH)
  ) u_regs_b (
      .clk    (clk),
      .wr_en  (result_write),
      .wr_addr(result_index),
      .wr_data(fma_result),
      .rd_en  (instr_s1.valid && !instr_s1.b_const),
      .rd_addr(REG_ADDR_W'(read_b_index_s1)),
      .rd_data(regs_operand_b_s2)
  );

  slv_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(REG_DEPTH)
  ) u_regs_c (
      .clk    (clk),
      .wr_en  (result_write),
      .wr_addr(result_index),
      .wr_data(fma_result),
      .rd_en  (instr_s1.valid && (instr_s1.c_kind == SETUP_C_REG)),
      .rd_addr(REG_ADDR_W'(instr_s1.c_index)),
      .rd_data(regs_operand_c_s2)
  );

  // ---------------------------------------------------------------------------
  // Operands and multiply-add
  // ---------------------------------------------------------------------------
  fp32_t operand_fma_a_s3;
  fp32_t operand_fma_b_s3;
  fp32_t operand_fma_c_s3;

  slv_setup_operand u_operand (
      .clk                     (clk),
      .cdc_setup_active        (cdc_setup_active),
      .setup_head_pose         (head_pose_q),
      .setup_operand_valid_s1  (instr_s1.valid),
      .setup_operand_layer_s1  (instr_s1.layer),
      .setup_operand_eye_s1    (instr_s1.eye),
      .setup_operand_valid_s2  (instr_s2.valid),
      .setup_operand_a_cfg_s2  (instr_s2.a_cfg),
      .setup_operand_a_neg_s2  (instr_s2.a_neg),
      .setup_operand_a_index_s2(instr_s2.a_index),
      .setup_operand_b_const_s2(instr_s2.b_const),
      .setup_operand_b_index_s2(instr_s2.b_index),
      .setup_operand_c_kind_s2 (instr_s2.c_kind),
      .setup_operand_c_neg_s2  (instr_s2.c_neg),
      .setup_operand_c_index_s2(instr_s2.c_index),
      .regs_operand_a_s2       (regs_operand_a_s2),
      .regs_operand_b_s2       (regs_operand_b_s2),
      .regs_operand_c_s2       (regs_operand_c_s2),
      .operand_fma_a_s3        (operand_fma_a_s3),
      .operand_fma_b_s3        (operand_fma_b_s3),
      .operand_fma_c_s3        (operand_fma_c_s3)
  );

  // The multiply-add runs while a program is in flight, which keeps it in step
  // with the routing pipeline below.
  slv_fp_fma u_fma (
      .clk(clk),
      .en (state_q != SETUP_IDLE),
      .a  (operand_fma_a_s3),
      .b  (operand_fma_b_s3),
      .c  (operand_fma_c_s3),
      .y  (fma_result)
  );

  result_route_t route_s1;

  always_comb begin
    route_s1.last        = instr_s1.last;
    route_s1.eye         = instr_s1.eye;
    route_s1.layer       = instr_s1.layer;
    route_s1.reg_write   = instr_s1.reg_write;
    route_s1.reg_index   = instr_s1.reg_index;
    route_s1.table_write = instr_s1.table_write;
    route_s1.table_both  = instr_s1.table_both;
    route_s1.table_word  = instr_s1.table_word;
    route_s1.eye_done    = instr_s1.eye_done;
  end

  slv_delay #(
      .WIDTH  ($bits(result_route_t)),
      .LATENCY(WRITE_DELAY)
  ) u_route (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (instr_s1.valid),
      .in_data  (route_s1),
      .out_valid(route_valid_wb),
      .out_data (route_wb)
  );

  assign retire_last = route_valid_wb && route_wb.last;

  // ---------------------------------------------------------------------------
  // Table writes and completion
  // ---------------------------------------------------------------------------
  logic table_eye_done_q;
  logic retire_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_table_write <= 1'b0;
      table_eye_done_q  <= 1'b0;
      retire_last_q     <= 1'b0;
    end else begin
      setup_table_write <= route_valid_wb && route_wb.table_write;
      table_eye_done_q  <= route_valid_wb && route_wb.eye_done;
      retire_last_q     <= retire_last;
    end
  end

  always_ff @(posedge clk) begin
    if (route_valid_wb && route_wb.table_write) begin
      setup_table_eye   <= route_wb.eye;
      setup_table_both  <= route_wb.table_both;
      setup_table_layer <= route_wb.layer;
      setup_table_word  <= route_wb.table_word;
      setup_table_data  <= fma_result;
    end
  end

  assign setup_table_bank = slice_bank_q;
  assign setup_eye_slice  = slice_index_q;
  assign setup_eye_bank   = slice_bank_q;

  // Ready and done wait until the table has formed the last entry's origin
  typedef struct packed {
    logic [EYES-1:0] eye_done;
    logic            retire;
  } completion_t;

  completion_t completion_now;
  completion_t completion_late;
  logic        completion_late_valid;

  // The last write of one eye can be a write to both only if it ends both
  assign completion_now = '{
          eye_done: {
            table_eye_done_q && (setup_table_both || setup_table_eye),
            table_eye_done_q && (setup_table_both || !setup_table_eye)
          },
          retire: retire_last_q
      };

  slv_delay #(
      .WIDTH  ($bits(completion_t)),
      .LATENCY(TABLE_ORIGIN_LATENCY)
  ) u_completion (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (table_eye_done_q || retire_last_q),
      .in_data  (completion_now),
      .out_valid(completion_late_valid),
      .out_data (completion_late)
  );

  assign retire_done = completion_late_valid && completion_late.retire;

  // Ready follows the record's write by a cycle, so a read in that cycle sees it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_eye_ready        <= '0;
      setup_frame_slice_done <= 1'b0;
      setup_frame_frame_done <= 1'b0;
    end else begin
      setup_eye_ready        <= '0;
      setup_frame_slice_done <= retire_done && program_slice_q;
      setup_frame_frame_done <= retire_done && !program_slice_q;
      if (completion_late_valid) begin
        setup_eye_ready <= completion_late.eye_done;
      end
    end
  end

endmodule
