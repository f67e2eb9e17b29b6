// =============================================================================
// tb_top_regs.sv : register map, strobes, errors and interrupts from the top
// =============================================================================

module tb_top_regs #(
    parameter int MAX_LAYERS    = 16,
    parameter int LANES_PER_EYE = 4,
    parameter int CACHE_KIB     = 32,
    parameter int MAX_WIDTH     = 1920
);

  import slv_pkg::*;
  import slv_tb_pkg::*;
  import slv_tb_sb_pkg::*;

  slv_tb_env #(
      .MAX_LAYERS     (MAX_LAYERS),
      .LANES_PER_EYE  (LANES_PER_EYE),
      .CACHE_KIB      (CACHE_KIB),
      .MAX_WIDTH      (MAX_WIDTH),
      .TEST_NAME      ("regs"),
      .WATCHDOG_CYCLES(300_000)
  ) u_env ();

  typedef struct {
    logic [APB_ADDR_W-1:0] address;
    logic [31:0]           reset_value;
    logic [31:0]           mask;
  } tb_register_t;

  tb_register_t registers[$];

  function automatic void add(input logic [APB_ADDR_W-1:0] address, input logic [31:0] value,
                              input logic [31:0] mask);
    tb_register_t entry;
    entry.address = address;
    entry.reset_value = value;
    entry.mask = mask;
    registers.push_back(entry);
  endfunction

  // Read-write registers with their reset values and implemented bits
  function automatic void build_map();
    add(REG_IRQ_ENABLE, 32'h0, 32'h0000_07FF);
    add(REG_DISPLAY_SIZE, 32'h0100_0100, 32'h0FFF_0FFF);
    add(REG_V_TOTAL, 32'h12C, 32'h0000_0FFF);
    add(REG_LEAD_LINES, 32'd2, 32'h0000_00FF);
    add(REG_LEAD_CYCLES, 32'd0, 32'h0000_FFFF);
    add(REG_POSE_WINDOW, 32'd400, 32'h0000_FFFF);
    add(REG_BACKGROUND, 32'h0, 32'h3FFF_FFFF);
    add(REG_GRID_BASE_LEFT_LO, 32'h0, 32'hFFFF_FF80);
    add(REG_GRID_BASE_LEFT_HI, 32'h0, 32'h0000_00FF);
    add(REG_GRID_BASE_RIGHT_LO, 32'h0, 32'hFFFF_FF80);
    add(REG_GRID_BASE_RIGHT_HI, 32'h0, 32'h0000_00FF);
    for (int k = 0; k < 3; k++) begin
      add(REG_EYE_POSITION_LEFT + 4 * k, 32'h0, 32'hFFFF_FFFF);
      add(REG_EYE_POSITION_RIGHT + 4 * k, 32'h0, 32'hFFFF_FFFF);
    end
    for (int n = 0; n < MAX_LAYERS; n += (n < 2) ? 1 : MAX_LAYERS - 3) begin
      add(REG_LAYER_BASE + LAYER_STRIDE * n, 32'h0, 32'hFF0F_037F);
      for (int w = 1; w < 11; w++) add(REG_LAYER_BASE + LAYER_STRIDE * n + 4 * w, 32'h0, '1);
      add(REG_LAYER_BASE + LAYER_STRIDE * n + 44, 32'h0, 32'hFFFF_FF80);
      add(REG_LAYER_BASE + LAYER_STRIDE * n + 48, 32'h0, 32'h0000_00FF);
      add(REG_LAYER_BASE + LAYER_STRIDE * n + 52, 32'h0, 32'h1FFF_1FFF);
      add(REG_LAYER_BASE + LAYER_STRIDE * n + 56, 32'h0, 32'h0);
      add(REG_LAYER_BASE + LAYER_STRIDE * n + 60, 32'h0, 32'h0);
    end
  endfunction

  logic [31:0] value;
  logic [31:0] pattern;
  int          waited;
  bit          aborted;

  initial begin
    build_map();
    u_env.reset_all();

    // Identity and reset values, read in the first cycle after the reset
    u_env.u_apb.expect_read(REG_ID, BLOCK_ID);
    u_env.u_apb.expect_read(REG_CTRL, 32'h0);
    u_env.u_apb.expect_read(REG_COMMIT, 32'h0);
    u_env.u_apb.expect_read(REG_IRQ_STATUS, 32'h0);
    repeat (20) @(posedge u_env.pclk);
    u_env.u_apb.expect_read(REG_STATUS, 32'h1, 32'h7);
    foreach (registers[k]) u_env.u_apb.expect_read(registers[k].address, registers[k].reset_value);

    // Every implemented bit set and cleared
    foreach (registers[k]) begin
      pattern = $urandom;
      u_env.u_apb.write(registers[k].address, pattern);
      u_env.u_apb.expect_read(registers[k].address, pattern & registers[k].mask);
      u_env.u_apb.write(registers[k].address, ~pattern);
      u_env.u_apb.expect_read(registers[k].address, ~pattern & registers[k].mask);
    end

    // Byte strobes
    u_env.u_apb.write(REG_BACKGROUND, 32'h0000_0000);
    u_env.u_apb.write(REG_BACKGROUND, 32'h3F7E_5D3C, 4'b0101);
    u_env.u_apb.expect_read(REG_BACKGROUND, 32'h007E_003C);
    u_env.u_apb.write(REG_BACKGROUND, 32'hFFFF_FFFF, 4'b1000);
    u_env.u_apb.expect_read(REG_BACKGROUND, 32'h3F7E_003C);

    // Read-only and unmapped offsets
    u_env.u_apb.expect_error(REG_ID, 1'b1, 32'h1234_5678);
    u_env.u_apb.expect_read(REG_ID, BLOCK_ID);
    u_env.u_apb.expect_error(REG_STATUS, 1'b1, 32'hFFFF_FFFF);
    for (int k = 0; k < COUNTERS; k++) u_env.u_apb.expect_error(REG_COUNTER_BASE + 4 * k, 1'b1);
    u_env.u_apb.expect_error(13'h018, 1'b0);
    u_env.u_apb.expect_error(13'h018, 1'b1, 32'h1);
    u_env.u_apb.expect_error(13'h050, 1'b0);
    u_env.u_apb.expect_error(13'h07C, 1'b1, 32'h1);
    u_env.u_apb.expect_error(13'h09C, 1'b0);

    // Words of the former eye orientation are unmapped, and a write there
    // leaves the eye positions alone
    u_env.u_apb.write(REG_EYE_POSITION_LEFT, 32'h3D03_126F);
    u_env.u_apb.write(REG_EYE_POSITION_RIGHT, 32'hBD03_126F);
    for (int k = 0; k < 4; k++) begin
      u_env.u_apb.expect_error(13'h060 + 13'(4 * k), 1'b0);
      u_env.u_apb.expect_error(13'h060 + 13'(4 * k), 1'b1, FP32_ONE);
      u_env.u_apb.expect_error(13'h080 + 13'(4 * k), 1'b0);
      u_env.u_apb.expect_error(13'h080 + 13'(4 * k), 1'b1, FP32_ONE);
    end
    u_env.u_apb.expect_read(REG_EYE_POSITION_LEFT, 32'h3D03_126F);
    u_env.u_apb.expect_read(REG_EYE_POSITION_RIGHT, 32'hBD03_126F);
    for (int k = 1; k < 3; k++) begin
      u_env.u_apb.expect_read(REG_EYE_POSITION_LEFT + 4 * k, sb.pending[REG_EYE_POSITION_LEFT/4+k]);
      u_env.u_apb.expect_read(REG_EYE_POSITION_RIGHT + 4 * k,
                              sb.pending[REG_EYE_POSITION_RIGHT/4+k]);
    end
    u_env.u_apb.expect_error(13'h0FC, 1'b0);
    u_env.u_apb.expect_error(13'h128, 1'b0);
    u_env.u_apb.expect_error(13'h0FFC, 1'b1, 32'h1);
    u_env.u_apb.expect_error(13'h1400, 1'b0);
    u_env.u_apb.expect_error(13'h1FFC, 1'b1, 32'h1);
    if (MAX_LAYERS < LAYER_LIMIT) begin
      u_env.u_apb.expect_error(REG_LAYER_BASE + LAYER_STRIDE * MAX_LAYERS, 1'b0);
      u_env.u_apb.expect_error(REG_LAYER_BASE + LAYER_STRIDE * MAX_LAYERS + 4, 1'b1, 32'h1);
    end

    // Counters read zero from a fresh core
    for (int k = 0; k < COUNTERS; k++) u_env.u_apb.expect_read(REG_COUNTER_BASE + 4 * k, 32'h0);

    // A stray read beat raises PROTOCOL_ERROR, which drives the interrupt once enabled
    u_env.u_mem.inject_stray(12);
    repeat (200) @(posedge u_env.clk);
    u_env.expect_counter(COUNT_PROTOCOL_ERRORS, 1, 1);
    u_env.u_apb.expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_PROTOCOL_ERROR);
    u_env.u_apb.write(REG_IRQ_ENABLE, 32'h0);
    repeat (2) @(posedge u_env.pclk);
    if (u_env.irq !== 1'b0) sb.error("irq high with nothing enabled");
    u_env.u_apb.write(REG_IRQ_ENABLE, 32'h1 << IRQ_PROTOCOL_ERROR);
    repeat (2) @(posedge u_env.pclk);
    if (u_env.irq !== 1'b1) sb.error("irq low with PROTOCOL_ERROR set and enabled");
    u_env.u_apb.write(REG_IRQ_STATUS, 32'h0);
    u_env.u_apb.expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_PROTOCOL_ERROR);
    u_env.u_apb.write(REG_IRQ_STATUS, 32'h1 << IRQ_PROTOCOL_ERROR);
    u_env.u_apb.expect_read(REG_IRQ_STATUS, 32'h0);
    repeat (2) @(posedge u_env.pclk);
    if (u_env.irq !== 1'b0) sb.error("irq still high after the status was cleared");

    // Counter reads during a core reset complete at once with zero
    fork
      u_env.core_reset(400);
      begin
        repeat (20) @(posedge u_env.pclk);
        u_env.u_apb.timed_read(REG_COUNTER_BASE + 4 * COUNT_PROTOCOL_ERRORS, value, waited,
                               aborted);
        if (value !== 32'h0) sb.error($sformatf("counter read %0h during a core reset", value));
        if (waited > 4) sb.error($sformatf("counter read in core reset waited %0d cycles", waited));
        u_env.u_apb.expect_read(REG_STATUS, 32'h0, 32'h1);
      end
    join

    // An access in the first cycle after the core reset ends
    u_env.u_apb.expect_read(REG_COUNTER_BASE + 4 * COUNT_PROTOCOL_ERRORS, 32'h0);
    u_env.u_apb.expect_read(REG_ID, BLOCK_ID);

    // Pending copy reads back, and an APB reset returns it to its default
    u_env.u_apb.write(REG_V_TOTAL, 32'h3CC);
    u_env.u_apb.write(REG_COMMIT, 32'h1);
    u_env.u_apb.expect_read(REG_COMMIT, 32'h0);
    u_env.u_apb.write(REG_CTRL, 32'h1);
    u_env.u_apb.expect_read(REG_CTRL, 32'h1);
    u_env.u_apb.write(REG_CTRL, 32'h0);
    u_env.apb_reset(5);
    u_env.u_apb.expect_read(REG_V_TOTAL, 32'h12C);
    u_env.u_apb.expect_read(REG_CTRL, 32'h0);
    u_env.u_apb.expect_read(REG_IRQ_ENABLE, 32'h0);
    u_env.finish();
  end

endmodule
