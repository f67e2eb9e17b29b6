// =============================================================================
// tb_regs.sv : register file and configuration crossing testbench
// =============================================================================

`timescale 1ps / 1ps

module tb_regs;
  import slv_pkg::*;

  parameter int unsigned MAX_LAYERS = 16;

  // ---------------------------------------------------------------------------
  // Map model
  // ---------------------------------------------------------------------------
  localparam int unsigned MAP_WORDS = 2048;
  localparam int unsigned LAYER_BYTES = 64;
  localparam int unsigned LAYER_SLOTS = 64;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  typedef enum int {
    KIND_UNMAPPED,
    KIND_ID,
    KIND_RW,
    KIND_COMMIT,
    KIND_STATUS,
    KIND_W1C,
    KIND_SHADOW,
    KIND_COUNTER
  } kind_e;

  typedef struct {
    kind_e       kind;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_spec_t;

  function automatic reg_spec_t spec_of(int unsigned byte_addr);
    /* verilator no_inline_task */
    reg_spec_t   spec;
    int unsigned word;
    int unsigned addr;
    addr       = byte_addr & 32'h1FFC;
    spec.kind  = KIND_UNMAPPED;
    spec.mask  = '0;
    spec.reset = '0;
    if (addr >= 32'h1000) begin
      if ((addr - 32'h1000) / LAYER_BYTES < MAX_LAYERS) begin
        word      = ((addr - 32'h1000) % LAYER_BYTES) / 4;
        spec.kind = KIND_SHADOW;
        spec.mask = 32'hFFFF_FFFF;
        if (word == 0) spec.mask = 32'hFF0F_037F;
        if (word == 11) spec.mask = 32'hFFFF_FF80;
        if (word == 12) spec.mask = 32'h0000_00FF;
        if (word == 13) spec.mask = 32'h1FFF_1FFF;
        if (word >= 14) spec.mask = 32'h0;
      end
      return spec;
    end
    case (addr)
      32'h000: begin
        spec.kind  = KIND_ID;
        spec.reset = 32'h534C_5601;
      end
      32'h004: begin
        spec.kind = KIND_RW;
        spec.mask = 32'h1;
      end
      32'h008: spec.kind = KIND_COMMIT;
      32'h00C: spec.kind = KIND_STATUS;
      32'h010: begin
        spec.kind = KIND_W1C;
        spec.mask = 32'h7FF;
      end
      32'h014: begin
        spec.kind = KIND_RW;
        spec.mask = 32'h7FF;
      end
      32'h020: begin
        spec.kind  = KIND_SHADOW;
        spec.mask  = 32'h0FFF_0FFF;
        spec.reset = 32'h0100_0100;
      end
      32'h024: begin
        spec.kind  = KIND_SHADOW;
        spec.mask  = 32'hFFF;
        spec.reset = 32'h12C;
      end
      32'h028: begin
        spec.kind  = KIND_SHADOW;
        spec.mask  = 32'hFF;
        spec.reset = 2;
      end
      32'h02C: begin
        spec.kind = KIND_SHADOW;
        spec.mask = 32'hFFFF;
      end
      32'h030: begin
        spec.kind  = KIND_SHADOW;
        spec.mask  = 32'hFFFF;
        spec.reset = 400;
      end
      32'h034: begin
        spec.kind = KIND_SHADOW;
        spec.mask = 32'h3FFF_FFFF;
      end
      32'h040, 32'h048: begin
        spec.kind = KIND_SHADOW;
        spec.mask = 32'hFFFF_FF80;
      end
      32'h044, 32'h04C: begin
        spec.kind = KIND_SHADOW;
        spec.mask = 32'hFF;
      end
      default: begin
        if ((addr >= 32'h070 && addr <= 32'h078) || (addr >= 32'h090 && addr <= 32'h098)) begin
          spec.kind = KIND_SHADOW;
          spec.mask = 32'hFFFF_FFFF;
        end else if (addr >= 32'h100 && addr <= 32'h124) begin
          spec.kind = KIND_COUNTER;
        end
      end
    endcase
    return spec;
  endfunction

  // ---------------------------------------------------------------------------
  // Clocks and resets
  // ---------------------------------------------------------------------------
  int unsigned     clk_half_ps = 1000;
  int unsigned     pclk_half_ps = 2700;
  logic            clk = 1'b0;
  logic            pclk = 1'b0;
  logic            rst_n = 1'b0;
  logic            presetn = 1'b0;
  longint unsigned clk_cycles = 0;
  longint unsigned pclk_cycles = 0;

  initial begin
    #(137);
    forever begin
      #(clk_half_ps) clk = ~clk;
    end
  end

  initial begin
    forever begin
      #(pclk_half_ps) pclk = ~pclk;
    end
  end

  always @(posedge clk) clk_cycles++;
  always @(posedge pclk) pclk_cycles++;

  initial begin
    wait (clk_cycles > WATCHDOG_CYCLES);
    $display("FAIL: tb_regs watchdog expired");
    $fatal(1, "watchdog");
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic             [APB_ADDR_W-1:0] apb_paddr = '0;
  logic                              apb_psel = 1'b0;
  logic                              apb_penable = 1'b0;
  logic                              apb_pwrite = 1'b0;
  logic             [APB_DATA_W-1:0] apb_pwdata = '0;
  logic             [           3:0] apb_pstrb = '0;
  logic             [           2:0] apb_pprot = '0;
  logic             [APB_DATA_W-1:0] apb_prdata;
  logic                              apb_pready;
  logic                              apb_pslverr;
  logic                              irq;

  slv_cfg_t                          regs_cdc_committed;
  logic                              regs_cdc_enable;
  logic                              cdc_regs_take_busy;
  logic                              regs_cdc_count_req;
  logic             [           3:0] regs_cdc_count_index;
  logic                              cdc_regs_count_ack;
  logic             [ COUNTER_W-1:0] cdc_regs_count_value;
  logic                              cdc_regs_core_ready;
  logic                              cdc_regs_running;
  logic             [  IRQ_BITS-1:0] cdc_regs_event;

  logic                              cdc_frame_enable;
  logic                              frame_cdc_take_req = 1'b0;
  logic                              cdc_frame_take_done;
  logic                              cdc_frame_take_valid;
  logic                              frame_cdc_running = 1'b0;
  slv_cfg_t                          cdc_core_active;
  slv_level_table_t                  cdc_core_levels;
  slv_events_t                       core_cdc_events = '0;

  slv_regs #(
      .MAX_LAYERS(MAX_LAYERS)
  ) dut_regs (
      .pclk                (pclk),
      .presetn             (presetn),
      .apb_paddr           (apb_paddr),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .irq                 (irq),
      .regs_cdc_committed  (regs_cdc_committed),
      .regs_cdc_enable     (regs_cdc_enable),
      .cdc_regs_take_busy  (cdc_regs_take_busy),
      .regs_cdc_count_req  (regs_cdc_count_req),
      .regs_cdc_count_index(regs_cdc_count_index),
      .cdc_regs_count_ack  (cdc_regs_count_ack),
      .cdc_regs_count_value(cdc_regs_count_value),
      .cdc_regs_core_ready (cdc_regs_core_ready),
      .cdc_regs_running    (cdc_regs_running),
      .cdc_regs_event      (cdc_regs_event)
  );

  slv_cfg_cdc #(
      .MAX_LAYERS(MAX_LAYERS)
  ) dut_cdc (
      .pclk                (pclk),
      .presetn             (presetn),
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_cdc_committed  (regs_cdc_committed),
      .regs_cdc_enable     (regs_cdc_enable),
      .cdc_regs_take_busy  (cdc_regs_take_busy),
      .regs_cdc_count_req  (regs_cdc_count_req),
      .regs_cdc_count_index(regs_cdc_count_index),
      .cdc_regs_count_ack  (cdc_regs_count_ack),
      .cdc_regs_count_value(cdc_regs_count_value),
      .cdc_regs_core_ready (cdc_regs_core_ready),
      .cdc_regs_running    (cdc_regs_running),
      .cdc_regs_event      (cdc_regs_event),
      .cdc_frame_enable    (cdc_frame_enable),
      .frame_cdc_take_req  (frame_cdc_take_req),
      .cdc_frame_take_done (cdc_frame_take_done),
      .cdc_frame_take_valid(cdc_frame_take_valid),
      .frame_cdc_running   (frame_cdc_running),
      .cdc_core_active     (cdc_core_active),
      .cdc_core_levels     (cdc_core_levels),
      .core_cdc_events     (core_cdc_events)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 20) begin
        $error("%s", message);
      end
    end
  endfunction

  // Pending and committed words as software sees them
  logic [31:0] pending_model[MAP_WORDS];
  logic [31:0] committed_model[MAP_WORDS];
  logic [31:0] ctrl_model;
  logic [31:0] irq_enable_model;

  function automatic void model_apb_reset();
    for (int unsigned word = 0; word < MAP_WORDS; word++) begin
      reg_spec_t spec = spec_of(word * 4);
      pending_model[word]   = (spec.kind == KIND_SHADOW) ? spec.reset : '0;
      committed_model[word] = pending_model[word];
    end
    ctrl_model       = '0;
    irq_enable_model = '0;
  endfunction

  // Build the configuration that the committed words describe
  // Active copy after a core reset: the registers' reset values, no layers
  function automatic slv_cfg_t reset_active();
    slv_cfg_t cfg = '0;
    cfg.general = GLOBAL_CFG_RESET;
    return cfg;
  endfunction

  function automatic slv_cfg_t cfg_of(logic [31:0] words[MAP_WORDS]);
    /* verilator no_inline_task */
    slv_cfg_t cfg = '0;
    cfg.general.width        = words['h20/4][11:0];
    cfg.general.height       = words['h20/4][27:16];
    cfg.general.v_total      = words['h24/4][11:0];
    cfg.general.lead_lines   = words['h28/4][7:0];
    cfg.general.lead_cycles  = words['h2C/4][15:0];
    cfg.general.pose_window  = words['h30/4][15:0];
    cfg.general.background   = words['h34/4][29:0];
    cfg.general.grid_base[0] = {words['h44/4][7:0], words['h40/4][31:7]};
    cfg.general.grid_base[1] = {words['h4C/4][7:0], words['h48/4][31:7]};
    for (int eye = 0; eye < 2; eye++) begin
      int unsigned base = (eye == 0) ? 'h70 / 4 : 'h90 / 4;
      cfg.general.eye_position[eye].x = words[base+0];
      cfg.general.eye_position[eye].y = words[base+1];
      cfg.general.eye_position[eye].z = words[base+2];
    end
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      int unsigned base = ('h1000 + LAYER_BYTES * layer) / 4;
      logic [31:0] ctrl = words[base];
      cfg.layer[layer].enable             = ctrl[0];
      cfg.layer[layer].cylinder           = ctrl[1];
      cfg.layer[layer].head_locked        = ctrl[2];
      cfg.layer[layer].eye_mask[0]        = ctrl[3];
      cfg.layer[layer].eye_mask[1]        = ctrl[4];
      cfg.layer[layer].straight_alpha     = ctrl[5];
      cfg.layer[layer].use_alpha          = ctrl[6];
      cfg.layer[layer].format             = slv_format_e'(ctrl[9:8]);
      cfg.layer[layer].levels             = ctrl[19:16];
      cfg.layer[layer].lod_bias           = ctrl[31:24];
      cfg.layer[layer].pose.orientation.x = words[base+1];
      cfg.layer[layer].pose.orientation.y = words[base+2];
      cfg.layer[layer].pose.orientation.z = words[base+3];
      cfg.layer[layer].pose.orientation.w = words[base+4];
      cfg.layer[layer].pose.position.x    = words[base+5];
      cfg.layer[layer].pose.position.y    = words[base+6];
      cfg.layer[layer].pose.position.z    = words[base+7];
      cfg.layer[layer].size_a             = words[base+8];
      cfg.layer[layer].size_b             = words[base+9];
      cfg.layer[layer].size_c             = words[base+10];
      cfg.layer[layer].tex_base           = {words[base+12][7:0], words[base+11][31:7]};
      cfg.layer[layer].tex_width          = words[base+13][12:0];
      cfg.layer[layer].tex_height         = words[base+13][28:16];
    end
    return cfg;
  endfunction

  // Line offsets of the mip levels, straight from the layout formula
  function automatic slv_level_table_t levels_of(slv_cfg_t cfg);
    /* verilator no_inline_task */
    slv_level_table_t table_value = '0;
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      longint offset = 0;
      int width0 = cfg.layer[layer].tex_width;
      int height0 = cfg.layer[layer].tex_height;
      for (int level = 0; level < LEVEL_LIMIT; level++) begin
        int width_l = (width0 >> level) > 1 ? (width0 >> level) : 1;
        int height_l = (height0 >> level) > 1 ? (height0 >> level) : 1;
        table_value[layer][level] = LEVEL_OFFSET_W'(offset);
        offset += ((width_l + 7) / 8) * ((height_l + 3) / 4);
      end
    end
    return table_value;
  endfunction

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------
  // Signals change and are sampled at the falling edge, so every value is
  // settled for the rising edge that registers it.
  int unsigned                  last_read_waits;
  int unsigned                  last_read_clk;

  // One driver process serves every transfer, so the transfer code exists
  // once however many tests call it.
  logic        [APB_ADDR_W-1:0] slot_addr;
  bit                           slot_write;
  logic        [          31:0] slot_wdata;
  logic        [           3:0] slot_strb;
  logic        [          31:0] slot_rdata;
  bit                           slot_error;
  int unsigned                  slot_waits;
  bit                           slot_busy = 1'b0;
  bit                           slot_abort = 1'b0;
  int unsigned                  read_data_changes = 0;

  initial begin : apb_driver
    longint unsigned start;
    forever begin
      wait (slot_busy);
      @(negedge pclk);
      start       = clk_cycles;
      apb_psel    = 1'b1;
      apb_penable = 1'b0;
      apb_paddr   = slot_addr;
      apb_pwrite  = slot_write;
      apb_pwdata  = slot_write ? slot_wdata : $urandom();
      apb_pstrb   = slot_write ? slot_strb : 4'h0;
      @(negedge pclk);
      apb_penable = 1'b1;
      slot_waits  = 0;
      #1;
      while (apb_pready !== 1'b1 && !slot_abort) begin
        @(negedge pclk);
        // A bridge may drive any PWDATA in a read's wait states
        if (!slot_write) begin
          apb_pwdata = $urandom();
          read_data_changes++;
        end
        #1;
        slot_waits++;
      end
      slot_rdata = apb_prdata;
      slot_error = apb_pslverr;
      if (!slot_abort) begin
        @(posedge pclk);
        #1;
      end
      apb_psel        = 1'b0;
      apb_penable     = 1'b0;
      last_read_waits = slot_waits;
      last_read_clk   = int'(clk_cycles - start);
      slot_busy       = 1'b0;
    end
  end

  task automatic apb_transfer(input logic [APB_ADDR_W-1:0] addr, input bit write,
                              input logic [31:0] wdata, input logic [3:0] strb,
                              output logic [31:0] rdata, output bit error,
                              output int unsigned waits);
    wait (!slot_busy);
    slot_addr  = addr;
    slot_write = write;
    slot_wdata = wdata;
    slot_strb  = strb;
    slot_busy  = 1'b1;
    wait (!slot_busy);
    rdata = slot_rdata;
    error = slot_error;
    waits = slot_waits;
  endtask

  // Drop a transfer whose caller was stopped, ahead of a reset
  task automatic apb_abort();
    if (slot_busy) begin
      slot_abort = 1'b1;
      wait (!slot_busy);
      slot_abort = 1'b0;
    end
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit error;
    int unsigned waits;
    reg_spec_t spec = spec_of(addr);
    apb_transfer(addr, 1'b1, data, strb, rdata, error, waits);
    model_write(addr, data, strb);
    check(error == (spec.kind inside {KIND_UNMAPPED, KIND_ID, KIND_STATUS, KIND_COUNTER}),
          $sformatf("write 0x%03h: PSLVERR %0d", addr, error));
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data);
    bit error;
    int unsigned waits;
    reg_spec_t spec = spec_of(addr);
    apb_transfer(addr, 1'b0, '0, '0, data, error, waits);
    check(error == (spec.kind == KIND_UNMAPPED), $sformatf("read 0x%03h: PSLVERR %0d", addr, error
          ));
  endtask

  function automatic logic [31:0] byte_mask_of(logic [3:0] strb);
    /* verilator no_inline_task */
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) begin
      mask[8*lane+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  function automatic void model_write(logic [APB_ADDR_W-1:0] addr, logic [31:0] data,
                                      logic [3:0] strb);
    reg_spec_t spec = spec_of(addr);
    logic [31:0] mask = byte_mask_of(strb) & spec.mask;
    int unsigned word = addr / 4;
    case (spec.kind)
      KIND_SHADOW: pending_model[word] = (pending_model[word] & ~mask) | (data & mask);
      KIND_RW: begin
        if (addr == 'h004) begin
          ctrl_model = (ctrl_model & ~mask) | (data & mask);
        end else begin
          irq_enable_model = (irq_enable_model & ~mask) | (data & mask);
        end
      end
      KIND_COMMIT: begin
        if (data[0] && strb[0]) begin
          committed_model = pending_model;
        end
      end
      default: ;
    endcase
  endfunction

  function automatic logic [31:0] model_read(logic [APB_ADDR_W-1:0] addr);
    reg_spec_t spec = spec_of(addr);
    case (spec.kind)
      KIND_ID: return spec.reset;
      KIND_SHADOW: return pending_model[addr/4];
      KIND_RW: return (addr == 'h004) ? ctrl_model : irq_enable_model;
      default: return '0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Core-side model
  // ---------------------------------------------------------------------------
  bit                             events_on = 1'b0;
  int unsigned                    event_rate = 8;
  longint unsigned                count_model      [COUNTERS];
  longint unsigned                count_recent     [COUNTERS];
  logic            [IRQ_BITS-1:0] irq_model = '0;

  function automatic void model_core_reset();
    for (int index = 0; index < COUNTERS; index++) begin
      count_model[index]  = 0;
      count_recent[index] = 0;
    end
  endfunction

  // Random event traffic in the core domain
  always @(negedge clk) begin
    slv_events_t events;
    events = '0;
    if (events_on && rst_n) begin
      if ($urandom_range(99) < event_rate) events.late_pose = 1'b1;
      if ($urandom_range(99) < event_rate) events.late_slice = 1'b1;
      if ($urandom_range(99) < event_rate) events.drops[0] = 4'($urandom_range(15));
      if ($urandom_range(99) < event_rate) events.drops[1] = 4'($urandom_range(15));
      if ($urandom_range(99) < event_rate) events.underflow[0] = 1'b1;
      if ($urandom_range(99) < event_rate) events.underflow[1] = 1'b1;
      if ($urandom_range(99) < event_rate) events.axi_error = 1'b1;
      if ($urandom_range(99) < event_rate) events.timing_error = 1'b1;
      if ($urandom_range(99) < event_rate) events.protocol_error = 1'b1;
      if ($urandom_range(99) < event_rate) events.frame = 1'b1;
    end
    core_cdc_events = events;
  end

  // Expected counts, kept in the order of the counter map
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_core_reset();
    end else begin
      longint unsigned increment[COUNTERS];
      for (int index = 0; index < COUNTERS; index++) begin
        increment[index] = 0;
      end
      increment[COUNT_LATE_POSES]      = core_cdc_events.late_pose;
      increment[COUNT_LATE_SLICES]     = core_cdc_events.late_slice;
      increment[COUNT_DROPS_LEFT]      = core_cdc_events.drops[0];
      increment[COUNT_DROPS_RIGHT]     = core_cdc_events.drops[1];
      increment[COUNT_UNDERFLOW_LEFT]  = core_cdc_events.underflow[0];
      increment[COUNT_UNDERFLOW_RIGHT] = core_cdc_events.underflow[1];
      increment[COUNT_AXI_ERRORS]      = core_cdc_events.axi_error;
      increment[COUNT_TIMING_ERRORS]   = core_cdc_events.timing_error;
      increment[COUNT_PROTOCOL_ERRORS] = core_cdc_events.protocol_error;
      for (int index = 0; index < COUNTERS; index++) begin
        count_recent[index] = count_model[index];
        count_model[index] += increment[index];
      end
      if (core_cdc_events.late_pose) irq_model[IRQ_LATE_POSE] = 1'b1;
      if (core_cdc_events.late_slice) irq_model[IRQ_LATE_SLICE] = 1'b1;
      if (core_cdc_events.drops[0] != 0) irq_model[IRQ_DROP_LEFT] = 1'b1;
      if (core_cdc_events.drops[1] != 0) irq_model[IRQ_DROP_RIGHT] = 1'b1;
      if (core_cdc_events.underflow[0]) irq_model[IRQ_UNDERFLOW_LEFT] = 1'b1;
      if (core_cdc_events.underflow[1]) irq_model[IRQ_UNDERFLOW_RIGHT] = 1'b1;
      if (core_cdc_events.axi_error) irq_model[IRQ_AXI_ERROR] = 1'b1;
      if (core_cdc_events.timing_error) irq_model[IRQ_TIMING_ERROR] = 1'b1;
      if (core_cdc_events.protocol_error) irq_model[IRQ_PROTOCOL_ERROR] = 1'b1;
    end
  end

  // Take request from frame control, held until done
  int unsigned last_take_clk;
  int unsigned last_take_pclk;

  task automatic core_take(output bit valid);
    longint unsigned clk_start;
    longint unsigned pclk_start;
    @(negedge clk);
    frame_cdc_take_req = 1'b1;
    clk_start = clk_cycles;
    pclk_start = pclk_cycles;
    do begin
      @(negedge clk);
    end while (cdc_frame_take_done !== 1'b1);
    valid = cdc_frame_take_valid;
    frame_cdc_take_req = 1'b0;
    last_take_clk = int'(clk_cycles - clk_start);
    last_take_pclk = int'(pclk_cycles - pclk_start);
    if (valid) begin
      count_model[COUNT_FRAMES]++;
      irq_model[IRQ_FRAME] = 1'b1;
    end else begin
      irq_model[IRQ_TAKE_DISCARDED] = 1'b1;
    end
  endtask

  task automatic check_active(slv_cfg_t expected, string label);
    check(cdc_core_active === expected, $sformatf(
          "%s: active copy differs from the committed model", label));
    check(cdc_core_levels === levels_of(expected), $sformatf(
          "%s: level table differs from the reference", label));
  endtask

  // ---------------------------------------------------------------------------
  // Reset helpers
  // ---------------------------------------------------------------------------
  task automatic apb_reset(int unsigned cycles);
    @(negedge pclk);
    presetn = 1'b0;
    model_apb_reset();
    irq_model = '0;
    repeat (cycles) @(negedge pclk);
    presetn = 1'b1;
  endtask

  task automatic core_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic settle();
    repeat (12) @(negedge pclk);
    repeat (12) @(negedge clk);
  endtask

  // Frame control asks for takes only while ENABLE is high, and after an APB
  // reset only once software has written ENABLE again
  task automatic enable_core();
    apb_write('h004, 32'h1);
    wait (cdc_frame_enable === 1'b1);
    repeat (2) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Register tests
  // ---------------------------------------------------------------------------
  task automatic check_word(logic [APB_ADDR_W-1:0] addr, string label);
    logic [31:0] data;
    apb_read(addr, data);
    check(data === model_read(addr), $sformatf(
          "%s: 0x%04h read 0x%08h, expected 0x%08h", label, addr, data, model_read(addr)));
  endtask

  function automatic logic [APB_ADDR_W-1:0] random_mapped_word();
    /* verilator no_inline_task */
    int unsigned pick = $urandom_range(3);
    if (pick == 0) begin
      int unsigned list[21] = '{
          'h004,
          'h014,
          'h020,
          'h024,
          'h028,
          'h02C,
          'h030,
          'h034,
          'h040,
          'h044,
          'h048,
          'h04C,
          'h060,
          'h06C,
          'h078,
          'h080,
          'h08C,
          'h098,
          'h070,
          'h088,
          'h064
      };
      return APB_ADDR_W'(list[$urandom_range(20)]);
    end
    return APB_ADDR_W'('h1000 + LAYER_BYTES * $urandom_range(
        MAX_LAYERS - 1
    ) + 4 * $urandom_range(
        15
    ));
  endfunction

  task automatic test_reset_values();
    logic [31:0] data;
    for (int unsigned addr = 0; addr < 'h100; addr += 4) begin
      reg_spec_t spec = spec_of(addr);
      if (spec.kind inside {KIND_ID, KIND_RW, KIND_SHADOW, KIND_COMMIT, KIND_W1C}) begin
        check_word(APB_ADDR_W'(addr), "reset value");
      end
    end
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      for (int word = 0; word < 16; word++) begin
        check_word(APB_ADDR_W'('h1000 + LAYER_BYTES * layer + 4 * word), "layer reset value");
      end
    end
    apb_read('h00C, data);
    check(data === 32'h1, $sformatf("STATUS after reset 0x%08h, expected CORE_READY only", data));
    for (int index = 0; index < COUNTERS; index++) begin
      apb_read(APB_ADDR_W'('h100 + 4 * index), data);
      check(data === 32'h0, $sformatf("counter %0d after reset 0x%08h", index, data));
    end
    check(regs_cdc_committed === cfg_of(committed_model), "committed copy after reset");
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic [31:0] status_before;
    // Every writable word of the map and one layer entry, with all ones and zeros
    for (int unsigned addr = 0; addr < 'h100; addr += 4) begin
      reg_spec_t spec = spec_of(addr);
      if (spec.kind inside {KIND_RW, KIND_SHADOW}) begin
        apb_write(APB_ADDR_W'(addr), 32'hFFFF_FFFF);
        check_word(APB_ADDR_W'(addr), "all ones");
        apb_write(APB_ADDR_W'(addr), 32'h0);
        check_word(APB_ADDR_W'(addr), "all zeros");
        apb_write(APB_ADDR_W'(addr), $urandom());
        check_word(APB_ADDR_W'(addr), "random");
      end
    end
    for (int word = 0; word < 16; word++) begin
      logic [APB_ADDR_W-1:0] addr = APB_ADDR_W'('h1000 + LAYER_BYTES * (MAX_LAYERS - 1) + 4 * word);
      apb_write(addr, 32'hFFFF_FFFF);
      check_word(addr, "layer all ones");
      apb_write(addr, $urandom());
      check_word(addr, "layer random");
    end
    // Read-only words ignore writes and flag them
    apb_write('h000, 32'h0);
    check_word('h000, "ID after write");
    apb_read('h00C, status_before);
    apb_write('h00C, 32'hFFFF_FFFF);
    apb_read('h00C, data);
    check(data === status_before, "STATUS changed by a write");
    apb_write('h104, 32'h1234);
    // COMMIT reads as zero
    apb_read('h008, data);
    check(data === 0, "COMMIT read not zero");
    apb_write('h014, 32'h0);
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    logic [31:0] snapshot[MAP_WORDS];
    int unsigned list[12] = '{
        'h018,
        'h01C,
        'h038,
        'h03C,
        'h050,
        'h05C,
        'h07C,
        'h09C,
        'h0FC,
        'h128,
        'h800,
        'hFFC
    };
    snapshot = pending_model;
    for (int index = 0; index < 12; index++) begin
      apb_read(APB_ADDR_W'(list[index]), data);
      check(data === 0, $sformatf("unmapped read 0x%03h returned 0x%08h", list[index], data));
      apb_write(APB_ADDR_W'(list[index]), $urandom());
    end
    for (int layer = MAX_LAYERS; layer < LAYER_SLOTS; layer += (layer < 20 ? 1 : 7)) begin
      logic [APB_ADDR_W-1:0] addr = APB_ADDR_W'('h1000 + LAYER_BYTES * layer + 4 * $urandom_range(
          15
      ));
      apb_read(addr, data);
      apb_write(addr, $urandom());
    end
    repeat (40) begin
      logic [APB_ADDR_W-1:0] addr = random_mapped_word();
      check_word(addr, "after unmapped writes");
    end
    check(pending_model == snapshot, "model changed by unmapped writes");
  endtask

  task automatic test_strobes();
    repeat (150) begin
      logic [APB_ADDR_W-1:0] addr = random_mapped_word();
      apb_write(addr, $urandom(), 4'($urandom_range(15)));
      check_word(addr, "byte strobes");
    end
    // IRQ_ENABLE and CTRL through strobes
    apb_write('h014, 32'h0000_07FF, 4'b0010);
    check_word('h014, "IRQ_ENABLE upper byte");
    apb_write('h014, 32'h0000_07FF, 4'b0001);
    check_word('h014, "IRQ_ENABLE lower byte");
    apb_write('h014, 32'h0, 4'hF);
    apb_write('h004, 32'h1, 4'b1110);
    check_word('h004, "CTRL with lane 0 off");
  endtask

  task automatic random_pending(int unsigned writes);
    repeat (writes) begin
      logic [APB_ADDR_W-1:0] addr = random_mapped_word();
      if (addr != 'h004 && addr != 'h014) begin
        apb_write(addr, $urandom());
      end
    end
  endtask

  task automatic random_textures();
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      int unsigned width = ($urandom_range(3) == 0) ? $urandom_range(16) : $urandom_range(1, 4096);
      int unsigned height = ($urandom_range(3) == 0) ? $urandom_range(16) : $urandom_range(1, 4096);
      if ($urandom_range(9) == 0) width = 4096;
      if ($urandom_range(9) == 0) height = 4096;
      apb_write(APB_ADDR_W'('h1000 + LAYER_BYTES * layer + 'h34), (height << 16) | width);
    end
  endtask

  task automatic test_commit();
    slv_cfg_t status_before;
    random_pending(60);
    status_before = cfg_of(committed_model);
    check(regs_cdc_committed === status_before, "committed copy changed before COMMIT");
    apb_write('h008, 32'h0);
    check(regs_cdc_committed === status_before, "COMMIT of zero copied");
    apb_write('h008, 32'h1, 4'b1110);
    check(regs_cdc_committed === status_before, "COMMIT with lane 0 strobe off copied");
    apb_write('h008, 32'h1);
    check(regs_cdc_committed === cfg_of(committed_model), "COMMIT did not copy the pending copy");
  endtask

  // ---------------------------------------------------------------------------
  // Take tests
  // ---------------------------------------------------------------------------
  int unsigned take_clk_max = 0;
  int unsigned busy_run = 0;
  int unsigned busy_max = 0;

  // Longest stretch of COMMIT hold per take, in pclk cycles
  always @(posedge pclk) begin
    if (cdc_regs_take_busy === 1'b1 && presetn && rst_n) begin
      busy_run++;
      if (busy_run > busy_max) busy_max = busy_run;
    end else begin
      busy_run = 0;
    end
  end

  int unsigned take_pclk_max = 0;
  int unsigned take_clk_min = 1 << 30;

  task automatic test_takes(int unsigned rounds);
    bit valid;
    repeat (rounds) begin
      random_textures();
      random_pending(20);
      apb_write('h008, 32'h1);
      core_take(valid);
      check(valid, "take without reset not valid");
      check_active(cfg_of(committed_model), "take");
      if (last_take_clk > take_clk_max) take_clk_max = last_take_clk;
      if (last_take_clk < take_clk_min) take_clk_min = last_take_clk;
      if (last_take_pclk > take_pclk_max) take_pclk_max = last_take_pclk;
    end
  endtask

  int unsigned commit_waited = 0;
  int unsigned commit_saw_new = 0;
  int unsigned commit_saw_old = 0;

  task automatic test_commit_during_take(int unsigned rounds);
    repeat (rounds) begin
      slv_cfg_t old_cfg;
      slv_cfg_t new_cfg;
      bit valid;
      int unsigned waits;
      int unsigned mode = $urandom_range(2);
      int unsigned delay = $urandom_range(12);
      int unsigned take_delay = (mode == 2) ? $urandom_range(12) : 0;
      logic [31:0] rdata;
      bit error;
      random_textures();
      apb_write('h008, 32'h1);
      old_cfg = cfg_of(committed_model);
      random_pending(10);
      new_cfg = cfg_of(pending_model);
      fork
        begin
          repeat (take_delay) @(negedge clk);
          core_take(valid);
        end
        begin
          if (mode == 0) begin
            wait (cdc_regs_take_busy === 1'b1);
          end else begin
            repeat (delay) @(negedge pclk);
          end
          apb_transfer('h008, 1'b1, 32'h1, 4'hF, rdata, error, waits);
          model_write('h008, 32'h1, 4'hF);
          if (waits > 0) commit_waited++;
        end
      join
      check(valid, "take during COMMIT not valid");
      check((cdc_core_active === old_cfg) || (cdc_core_active === new_cfg),
            "take saw a mixed copy");
      check(cdc_core_levels === levels_of(cdc_core_active), "level table of a take during COMMIT");
      if (cdc_core_active === new_cfg && new_cfg !== old_cfg) commit_saw_new++;
      if (cdc_core_active === old_cfg && new_cfg !== old_cfg) commit_saw_old++;
      check(regs_cdc_committed === new_cfg, "COMMIT after a take did not land");
    end
    check(commit_waited > 0, "no COMMIT was held by a take");
  endtask

  task automatic test_take_busy_status();
    bit valid;
    bit seen = 1'b0;
    logic [31:0] data;
    fork
      core_take(valid);
      begin
        repeat (40) begin
          apb_read('h00C, data);
          if (data[2]) seen = 1'b1;
        end
      end
    join
    check(seen, "STATUS.TAKE_BUSY never seen during a take");
  endtask

  // ---------------------------------------------------------------------------
  // Counter and interrupt tests
  // ---------------------------------------------------------------------------
  int unsigned count_read_waits_max = 0;
  int unsigned count_read_waits_min = 1 << 30;
  int unsigned count_read_clk_max = 0;

  task automatic read_counters_exact(string label);
    logic [31:0] data;
    for (int index = 0; index < COUNTERS; index++) begin
      apb_read(APB_ADDR_W'('h100 + 4 * index), data);
      check(data === 32'(count_model[index]), $sformatf(
            "%s: counter %0d read %0d, expected %0d", label, index, data, count_model[index]));
      if (last_read_waits > count_read_waits_max) count_read_waits_max = last_read_waits;
      if (last_read_waits < count_read_waits_min) count_read_waits_min = last_read_waits;
      if (last_read_clk > count_read_clk_max) count_read_clk_max = last_read_clk;
    end
  endtask

  task automatic test_counters();
    logic [31:0] data;
    events_on = 1'b1;
    repeat (30) begin
      int index = $urandom_range(COUNTERS - 1);
      longint unsigned low = count_recent[index];
      apb_read(APB_ADDR_W'('h100 + 4 * index), data);
      check((data >= 32'(low)) && (data <= 32'(count_model[index])), $sformatf(
            "counter %0d read %0d outside [%0d, %0d] under traffic",
            index,
            data,
            low,
            count_model[index]
            ));
    end
    events_on = 1'b0;
    settle();
    read_counters_exact("quiet");
  endtask

  task automatic test_interrupts();
    logic [31:0] data;
    apb_write('h010, 32'h7FF);
    irq_model = '0;
    events_on = 1'b1;
    repeat (200) @(negedge clk);
    events_on = 1'b0;
    settle();
    apb_read('h010, data);
    check(data[IRQ_BITS-1:0] === irq_model, $sformatf(
          "IRQ_STATUS 0x%03h, expected 0x%03h", data, irq_model));
    check(irq === 1'b0, "irq high with nothing enabled");
    apb_write('h014, 32'h0000_0004);
    repeat (2) @(negedge pclk);
    check(irq === irq_model[IRQ_LATE_SLICE], "irq does not follow LATE_SLICE");
    apb_write('h010, 32'h0000_0004, 4'b1110);
    apb_read('h010, data);
    check(data[IRQ_BITS-1:0] === irq_model, "W1C with lane 0 strobe off cleared a bit");
    apb_write('h010, 32'h0000_0004);
    irq_model[IRQ_LATE_SLICE] = 1'b0;
    apb_read('h010, data);
    check(data[IRQ_BITS-1:0] === irq_model, "W1C of LATE_SLICE");
    repeat (2) @(negedge pclk);
    check(irq === 1'b0, "irq high after its bit was cleared");
    apb_write('h010, 32'h7FF);
    irq_model = '0;
    apb_write('h014, 32'h0000_0001);
    test_takes(1);
    settle();
    apb_read('h010, data);
    check(data[IRQ_BITS-1:0] === 11'h001, $sformatf("FRAME after a take: IRQ_STATUS 0x%03h", data));
    check(irq === 1'b1, "irq low with FRAME enabled and set");
    apb_write('h010, 32'h7FF);
    irq_model = '0;
    apb_write('h014, 32'h0);
  endtask

  task automatic test_enable_running();
    logic [31:0] data;
    apb_write('h004, 32'h1);
    repeat (4) @(negedge clk);
    check(cdc_frame_enable === 1'b1, "ENABLE did not reach the core");
    frame_cdc_running = 1'b1;
    settle();
    apb_read('h00C, data);
    check(data === 32'h3, $sformatf("STATUS 0x%08h with the engine running", data));
    frame_cdc_running = 1'b0;
    apb_write('h004, 32'h0);
    settle();
    check(cdc_frame_enable === 1'b0, "ENABLE did not fall in the core");
    apb_read('h00C, data);
    check(data === 32'h1, $sformatf("STATUS 0x%08h with the engine stopped", data));
  endtask

  // ---------------------------------------------------------------------------
  // Reset tests
  // ---------------------------------------------------------------------------
  int unsigned reset_read_zero = 0;
  int unsigned reset_read_value = 0;
  int unsigned discard_seen = 0;

  task automatic test_core_reset_reads();
    logic [31:0] data;
    bit error;
    int unsigned waits;
    // Reads while the core is in reset finish at once with zero
    events_on = 1'b1;
    repeat (100) @(negedge clk);
    events_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (8) @(negedge pclk);
    for (int index = 0; index < COUNTERS; index++) begin
      apb_transfer(APB_ADDR_W'('h100 + 4 * index), 1'b0, '0, '0, data, error, waits);
      check(data === 0 && !error, $sformatf(
            "counter %0d read during core reset returned 0x%08h", index, data));
      check(waits == 0, $sformatf("counter read during core reset waited %0d cycles", waits));
    end
    apb_read('h00C, data);
    check(data[0] === 1'b0, "CORE_READY set during core reset");
    @(negedge clk);
    rst_n = 1'b1;
    settle();
    read_counters_exact("after core reset");
    // A read waiting when the core reset starts completes, with zero or the
    // value the core had already sent
    repeat (24) begin
      longint unsigned expected;
      events_on = 1'b1;
      repeat ($urandom_range(20, 60)) @(negedge clk);
      events_on = 1'b0;
      repeat (4) @(negedge clk);
      expected = count_model[COUNT_DROPS_LEFT];
      fork
        apb_transfer(APB_ADDR_W'('h10C), 1'b0, '0, '0, data, error, waits);
        begin
          wait (regs_cdc_count_req === 1'b1);
          repeat ($urandom_range(0, 16)) @(negedge clk);
          core_reset($urandom_range(1, 12));
        end
      join
      check(!error && (data === 0 || data === 32'(expected)), $sformatf(
            "read across a core reset returned %0d, expected 0 or %0d", data, expected));
      if (data === 0) reset_read_zero++;
      else reset_read_value++;
      settle();
    end
  endtask

  task automatic test_apb_reset_during_take();
    repeat (12) begin
      bit valid;
      logic [31:0] data;
      slv_cfg_t active_before;
      slv_level_table_t levels_before;
      random_textures();
      apb_write('h008, 32'h1);
      enable_core();
      active_before = cdc_core_active;
      levels_before = cdc_core_levels;
      fork
        core_take(valid);
        begin
          // Reset asserted asynchronously inside the hold window, after the
          // copy has been captured
          wait (dut_cdc.u_take.capture === 1'b1);
          @(posedge clk);
          repeat ($urandom_range(0, 2)) @(negedge clk);
          // Off both clock edges, to keep the assertion sampling free of races
          #(1 + $urandom_range(0, clk_half_ps - 2) + ($urandom_range(1) ? clk_half_ps : 0));
          if ($time % 100 == 0) #1;
          presetn = 1'b0;
          model_apb_reset();
          irq_model = '0;
          repeat ($urandom_range(2, 5)) @(negedge pclk);
          presetn = 1'b1;
        end
      join
      check(!valid, "take across an APB reset not discarded");
      check(cdc_core_active === active_before, "discarded copy reached the active copy");
      check(cdc_core_levels === levels_before, "discarded copy changed the level table");
      settle();
      apb_read('h010, data);
      check(data[IRQ_TAKE_DISCARDED] === 1'b1, "TAKE_DISCARDED not raised");
      if (data[IRQ_TAKE_DISCARDED]) discard_seen++;
      apb_write('h010, 32'h7FF);
      irq_model = '0;
      read_counters_exact("after a discarded take");
    end
    // Once ENABLE is written again, the next take brings the reset copy
    begin
      bit valid;
      enable_core();
      core_take(valid);
      check(valid, "take after APB reset not valid");
      check_active(cfg_of(committed_model), "take after APB reset");
    end
  endtask

  // APB reset in each core cycle from the take request to the capture. The
  // register side answers the standing request once its reset ends, so the
  // core must not take that answer as the acknowledge of its take.
  int unsigned captures = 0;
  int unsigned early_discards = 0;

  always @(posedge clk) begin
    if (dut_cdc.u_take.capture === 1'b1) captures++;
  end

  task automatic test_apb_reset_before_capture();
    bit captured;
    captured = 1'b0;
    for (int unsigned delay = 0; !captured; delay++) begin
      bit valid;
      logic [31:0] data;
      slv_cfg_t active_before;
      slv_level_table_t levels_before;
      int unsigned captures_before;
      random_textures();
      apb_write('h008, 32'h1);
      enable_core();
      core_take(valid);
      check(valid, "take before an early APB reset not valid");
      settle();
      apb_write('h010, 32'h7FF);
      irq_model = '0;
      active_before = cdc_core_active;
      levels_before = cdc_core_levels;
      captures_before = captures;
      fork
        core_take(valid);
        begin
          wait (frame_cdc_take_req === 1'b1);
          repeat (delay) @(negedge clk);
          captured = (captures != captures_before);
          if (!captured) begin
            #(1 + $urandom_range(0, clk_half_ps - 2));
            presetn = 1'b0;
            model_apb_reset();
            irq_model = '0;
            repeat ($urandom_range(1, 5)) @(negedge pclk);
            presetn = 1'b1;
          end
        end
      join
      if (!captured) begin
        early_discards++;
        check(!valid, $sformatf("APB reset %0d cycles into a take not discarded", delay));
        check(cdc_core_active === active_before, $sformatf(
              "APB reset %0d cycles into a take changed the active copy", delay));
        check(cdc_core_levels === levels_before, $sformatf(
              "APB reset %0d cycles into a take changed the level table", delay));
        settle();
        apb_read('h010, data);
        check(data[IRQ_TAKE_DISCARDED] === 1'b1, $sformatf(
              "TAKE_DISCARDED not raised by an APB reset %0d cycles into a take", delay));
        check(data[IRQ_FRAME] === 1'b0, $sformatf(
              "FRAME raised by a take across an APB reset %0d cycles into it", delay));
        apb_write('h010, 32'h7FF);
        irq_model = '0;
        read_counters_exact("after an APB reset early in a take");
      end
      settle();
    end
    check(early_discards >= 4, $sformatf(
          "only %0d takes were reset before their capture", early_discards));
  endtask

  // Core reset in the middle of a take, with a COMMIT held behind it
  task automatic test_core_reset_during_take();
    repeat (12) begin
      logic [31:0] rdata;
      bit error;
      int unsigned waits;
      bit valid;
      random_textures();
      apb_write('h008, 32'h1);
      random_pending(6);
      fork
        begin
          @(negedge clk);
          frame_cdc_take_req = 1'b1;
          while (cdc_frame_take_done !== 1'b1 && rst_n === 1'b1) @(negedge clk);
          frame_cdc_take_req = 1'b0;
        end
        begin
          if ($urandom_range(1)) begin
            wait (cdc_regs_take_busy === 1'b1);
            fork
              begin
                apb_transfer('h008, 1'b1, 32'h1, 4'hF, rdata, error, waits);
                model_write('h008, 32'h1, 4'hF);
              end
            join_none
            repeat ($urandom_range(0, 4)) @(negedge clk);
          end else begin
            repeat ($urandom_range(2, 200)) @(negedge clk);
          end
          core_reset($urandom_range(1, 20));
        end
      join
      wait fork;
      check(cdc_core_active === reset_active(),
            "active copy not returned to the reset values by a core reset during a take");
      settle();
      check(regs_cdc_committed === cfg_of(committed_model),
            "committed copy after a core reset during a take");
      core_take(valid);
      check(valid, "take after a core reset during a take not valid");
      check_active(cfg_of(committed_model), "take after a core reset during a take");
    end
  endtask

  // APB reset in the middle of a counter read, then an immediate read of
  // another counter, which must not take the old acknowledge as its own
  task automatic test_apb_reset_during_read();
    repeat (12) begin
      logic [31:0] data;
      bit error;
      int unsigned waits;
      int first = $urandom_range(COUNTERS - 1);
      int second = (first + 1 + $urandom_range(COUNTERS - 2)) % COUNTERS;
      events_on = 1'b1;
      repeat ($urandom_range(20, 80)) @(negedge clk);
      events_on = 1'b0;
      repeat (4) @(negedge clk);
      fork
        begin
          fork
            apb_transfer(APB_ADDR_W'('h100 + 4 * first), 1'b0, '0, '0, data, error, waits);
          join_none
          wait (regs_cdc_count_req === 1'b1);
          repeat ($urandom_range(0, 8)) @(negedge pclk);
          disable fork;
          @(negedge pclk);
          apb_abort();
        end
      join
      presetn = 1'b0;
      model_apb_reset();
      irq_model = '0;
      repeat ($urandom_range(1, 2)) @(negedge pclk);
      presetn = 1'b1;
      apb_transfer(APB_ADDR_W'('h100 + 4 * second), 1'b0, '0, '0, data, error, waits);
      check(!error && data === 32'(count_model[second]), $sformatf(
            "read after an APB reset mid-read returned %0d, expected counter %0d = %0d",
            data,
            second,
            count_model[second]
            ));
    end
    read_counters_exact("after APB resets during reads");
  endtask

  task automatic apb_traffic(int unsigned transfers);
    repeat (transfers) begin
      logic [APB_ADDR_W-1:0] addr = random_mapped_word();
      if ($urandom_range(1)) begin
        if (addr != 'h004) apb_write(addr, $urandom(), 4'($urandom_range(15)));
      end else begin
        check_word(addr, "traffic");
      end
    end
  endtask

  task automatic test_core_reset_midtraffic();
    bit valid;
    slv_cfg_t committed_cfg;
    // Committed table, then a half-written pending table
    random_textures();
    apb_write('h008, 32'h1);
    committed_cfg = cfg_of(committed_model);
    events_on = 1'b1;
    fork
      apb_traffic(80);
      begin
        repeat ($urandom_range(50, 200)) @(negedge clk);
        events_on = 1'b0;
        core_reset($urandom_range(3, 40));
      end
    join
    events_on = 1'b0;
    check(cdc_core_active === reset_active(),
          "active copy not returned to the reset values by the core reset");
    // Every register kept its value
    for (int unsigned addr = 'h20; addr < 'h100; addr += 4) begin
      if (spec_of(addr).kind == KIND_SHADOW) check_word(APB_ADDR_W'(addr), "after core reset");
    end
    check(regs_cdc_committed === committed_cfg, "committed copy changed by a core reset");
    settle();
    read_counters_exact("core reset mid-traffic");
    core_take(valid);
    check(valid, "take after core reset not valid");
    check_active(committed_cfg, "take after core reset");
  endtask

  task automatic test_apb_reset_midtraffic();
    events_on = 1'b1;
    fork
      begin
        fork
          apb_traffic(200);
        join_none
        repeat ($urandom_range(20, 150)) @(negedge pclk);
        disable fork;
        @(negedge pclk);
        apb_abort();
      end
    join
    apb_reset($urandom_range(1, 6));
    repeat (100) @(negedge clk);
    events_on = 1'b0;
    settle();
    test_reset_values_quick();
    read_counters_exact("APB reset mid-traffic");
    check(cdc_frame_enable === 1'b0, "ENABLE still high in the core after APB reset");
  endtask

  task automatic test_reset_values_quick();
    repeat (40) check_word(random_mapped_word(), "reset value after APB reset");
    check(regs_cdc_committed === cfg_of(committed_model), "committed copy after APB reset");
  endtask

  task automatic test_first_cycle_after_reset();
    logic [31:0] data;
    bit error;
    int unsigned waits;
    bit valid;
    // APB access in the first cycle after the APB reset
    @(negedge pclk);
    presetn = 1'b0;
    model_apb_reset();
    irq_model = '0;
    repeat (3) @(negedge pclk);
    fork
      begin
        // Setup phase registered by the first rising edge after release
        presetn = 1'b1;
        apb_psel = 1'b1;
        apb_penable = 1'b0;
        apb_paddr = 'h024;
        apb_pwrite = 1'b1;
        apb_pwdata = 32'h0000_0123;
        apb_pstrb = 4'hF;
        @(negedge pclk);
        apb_penable = 1'b1;
        #1;
        while (apb_pready !== 1'b1) begin
          @(negedge pclk);
          #1;
        end
        check(apb_pslverr === 1'b0, "first write after APB reset flagged");
        @(posedge pclk);
        #1;
        apb_psel = 1'b0;
        apb_penable = 1'b0;
        model_write('h024, 32'h0000_0123, 4'hF);
      end
    join
    check_word('h024, "first write after APB reset");
    check_word('h000, "ID after APB reset");
    apb_read('h100, data);
    check(data === 32'(count_model[COUNT_FRAMES]), "counter read right after APB reset");
    // Core take and counter read in the first cycle after the core reset
    apb_write('h008, 32'h1);
    enable_core();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    fork
      begin
        rst_n = 1'b1;
        frame_cdc_take_req = 1'b1;
        do @(negedge clk); while (cdc_frame_take_done !== 1'b1);
        valid = cdc_frame_take_valid;
        frame_cdc_take_req = 1'b0;
        count_model[COUNT_FRAMES]++;
        irq_model[IRQ_FRAME] = 1'b1;
      end
      begin
        apb_transfer('h100, 1'b0, '0, '0, data, error, waits);
        check(!error && (data === 0 || data === 1), $sformatf(
              "counter read at core reset release %0d", data));
      end
    join
    check(valid, "take in the first cycle after core reset not valid");
    check_active(cfg_of(committed_model), "take in the first cycle after core reset");
    settle();
    read_counters_exact("after first-cycle take");
  endtask

  // ENABLE written in the setup phase of the first pclk cycle after an APB
  // reset, with ENABLE high or low before the reset. Frame control asks for
  // a take in the first core cycle after it sees ENABLE, and the take must
  // be valid with the committed copy at its reset values.
  int unsigned enable_first_takes = 0;
  bit          enable_seen_low;

  task automatic test_enable_first_cycle_after_reset();
    for (int unsigned round = 0; round < 8; round++) begin
      bit valid;
      if (round % 2 == 0) begin
        apb_write('h004, 32'h1);
        wait (cdc_frame_enable === 1'b1);
      end else begin
        apb_write('h004, 32'h0);
        wait (cdc_frame_enable === 1'b0);
      end
      settle();
      @(negedge pclk);
      #($urandom_range(0, pclk_half_ps - 2));
      presetn = 1'b0;
      model_apb_reset();
      irq_model = '0;

      // The core sees ENABLE fall a few core cycles after presetn, and frame
      // control asks for the take only once it has seen ENABLE again
      enable_seen_low = 1'b0;
      fork
        begin
          wait (cdc_frame_enable === 1'b0);
          enable_seen_low = 1'b1;
        end
      join_none

      repeat ($urandom_range(1, 4)) @(negedge pclk);
      presetn     = 1'b1;
      apb_psel    = 1'b1;
      apb_penable = 1'b0;
      apb_paddr   = 'h004;
      apb_pwrite  = 1'b1;
      apb_pwdata  = 32'h0000_0001;
      apb_pstrb   = 4'hF;
      @(negedge pclk);
      apb_penable = 1'b1;
      #1;
      while (apb_pready !== 1'b1) begin
        @(negedge pclk);
        #1;
      end
      @(posedge pclk);
      #1;
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
      model_write('h004, 32'h0000_0001, 4'hF);
      wait (enable_seen_low);
      wait (cdc_frame_enable === 1'b1);
      core_take(valid);
      enable_first_takes++;
      check(valid, $sformatf(
            "round %0d: take after ENABLE in the first cycle after an APB reset discarded", round));
      check_active(cfg_of(committed_model), $sformatf(
                   "round %0d: take after ENABLE in the first cycle after an APB reset", round));
      settle();
      apb_write('h010, 32'h7FF);
      irq_model = '0;
    end
  endtask

  // Core reset while a COMMIT is held by a take. The global part of the
  // committed copy is made to keep its value at the first pclk edge after
  // rst_n falls, as its flops may do if their load enable changes in that
  // edge's setup window while the layer part loads. The COMMIT must still
  // complete with the whole pending copy committed.
  int unsigned commit_split_forced = 0;

  task automatic test_commit_split_core_reset();
    repeat (12) begin
      logic [31:0] rdata;
      bit error;
      int unsigned waits;
      random_textures();
      apb_write('h008, 32'h1);
      random_textures();
      apb_write('h024, $urandom());
      apb_write('h040, $urandom());
      fork
        begin
          @(negedge clk);
          frame_cdc_take_req = 1'b1;
          while (cdc_frame_take_done !== 1'b1 && rst_n === 1'b1) @(negedge clk);
          frame_cdc_take_req = 1'b0;
        end
        begin
          slv_global_cfg_t held_global;
          bit completed;
          wait (cdc_regs_take_busy === 1'b1);
          fork
            begin
              apb_transfer('h008, 1'b1, 32'h1, 4'hF, rdata, error, waits);
              model_write('h008, 32'h1, 4'hF);
            end
          join_none
          wait (dut_regs.commit_request === 1'b1);
          repeat ($urandom_range(0, 2)) @(negedge pclk);
          #(1 + $urandom_range(0, pclk_half_ps - 2));
          if ($time % 100 == 0) #1;
          rst_n = 1'b0;
          held_global = dut_regs.committed_global_q;
          @(posedge pclk);
          // PREADY as the bridge sees it at this edge
          completed = (apb_pready === 1'b1) && (dut_regs.commit_request === 1'b1);
          #1;
          if (dut_regs.committed_global_q !== held_global) commit_split_forced++;
          force dut_regs.committed_global_q = held_global;
          #1;
          if (completed) begin
            check(regs_cdc_committed === cfg_of(pending_model),
                  "COMMIT completed across a core reset with a torn committed copy");
          end
          @(negedge pclk);
          release dut_regs.committed_global_q;
          repeat ($urandom_range(1, 20)) @(negedge clk);
          rst_n = 1'b1;
        end
      join
      wait fork;
      settle();
      check(regs_cdc_committed === cfg_of(committed_model),
            "COMMIT held across a core reset left a torn committed copy");
    end
  endtask

  // Core reset while an event pulse of the acknowledging half is high.
  // IRQ_STATUS is made to take, at the first pclk edge after rst_n falls,
  // the next value that it had before the reset, as its flops may do if the
  // pulse ends in that edge's setup window while irq takes the new value.
  // IRQ_STATUS and irq must still agree.
  logic        [IRQ_BITS-1:0] event_pulse;
  int unsigned                event_split_forced = 0;

  for (genvar bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin : g_event_pulse
    assign event_pulse[bit_index] = dut_cdc.g_event[bit_index].u_event_sync.u_ack.ack_new;
  end

  task automatic test_event_split_core_reset();
    apb_write('h014, 32'h7FF);
    repeat (12) begin
      logic [IRQ_BITS-1:0] held_status;
      apb_write('h010, 32'h7FF);
      irq_model = '0;
      events_on = 1'b1;
      wait (event_pulse !== '0);
      events_on = 1'b0;
      #(1 + $urandom_range(0, pclk_half_ps - 2));
      if ($time % 100 == 0) #1;
      held_status = dut_regs.irq_status_d;
      rst_n = 1'b0;
      @(posedge pclk);
      #1;
      if (dut_regs.irq_status_q !== held_status) event_split_forced++;
      force dut_regs.irq_status_q = held_status;
      @(negedge pclk);
      release dut_regs.irq_status_q;
      check(irq === |(held_status & irq_enable_model[IRQ_BITS-1:0]), $sformatf(
            "irq %0d with IRQ_STATUS 0x%03h after a core reset cut an event", irq, held_status));
      repeat ($urandom_range(1, 20)) @(negedge clk);
      rst_n = 1'b1;
      settle();
    end
    apb_write('h010, 32'h7FF);
    irq_model = '0;
    apb_write('h014, 32'h0);
    settle();
    read_counters_exact("after core resets that cut events");
  endtask

  // An APB reset that falls in a core cycle in which an event is launched.
  // The launch clears the pending flag, so it must keep its value until the
  // next clk edge, or flops sampling it in their setup window could drop the
  // event or launch it twice.
  logic        [IRQ_BITS-1:0] event_launch;
  int unsigned                launch_resets = 0;

  for (genvar bit_index = 0; bit_index < IRQ_BITS; bit_index++) begin : g_event_launch
    assign event_launch[bit_index] = dut_cdc.g_event[bit_index].u_event_sync.core_launch;
  end

  task automatic test_apb_reset_at_launch();
    repeat (16) begin
      logic [IRQ_BITS-1:0] held_launch;
      events_on = 1'b1;
      wait (event_launch !== '0);
      #(1 + $urandom_range(0, 2 * clk_half_ps - 4));
      if ($time % 100 == 0) #1;
      held_launch = event_launch;
      if (held_launch !== '0) begin
        presetn = 1'b0;
        model_apb_reset();
        irq_model = '0;
        #1;
        launch_resets++;
        check(event_launch === held_launch, $sformatf(
              "event launch 0x%03h moved to 0x%03h with presetn between clk edges",
              held_launch,
              event_launch
              ));
      end else begin
        @(negedge pclk);
        presetn = 1'b0;
        model_apb_reset();
        irq_model = '0;
      end
      events_on = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge pclk);
      presetn = 1'b1;
      settle();
      apb_write('h010, 32'h7FF);
      irq_model = '0;
    end
    check(launch_resets > 0, "no APB reset fell in a launch cycle");
    settle();
    read_counters_exact("after APB resets at event launches");
  endtask

  // ENABLE rises and an APB reset follows in the next pclk cycle, as in a
  // write of CTRL just before presetn. The take that frame control then asks
  // for, from the stale synchronized ENABLE or from a take point that waits
  // for the frame in production, comes before, during or after the reset's
  // end. It must be discarded rather than take the reset committed copy, and
  // the next ENABLE must take the copy that software commits again.
  int unsigned stale_takes = 0;

  task automatic test_stale_take_after_apb_reset();
    for (int unsigned delay = 0; delay < 40; delay += 3) begin
      bit valid;
      logic [31:0] data;
      slv_cfg_t active_before;
      slv_level_table_t levels_before;
      random_textures();
      random_pending(4);
      apb_write('h008, 32'h1);
      enable_core();
      core_take(valid);
      check(valid, "take before a stale take not valid");
      settle();
      apb_write('h010, 32'h7FF);
      irq_model = '0;
      active_before = cdc_core_active;
      levels_before = cdc_core_levels;
      apb_write('h004, 32'h0);
      wait (cdc_frame_enable === 1'b0);
      apb_write('h004, 32'h1);
      fork
        begin
          #(1 + $urandom_range(0, pclk_half_ps - 2));
          if ($time % 100 == 0) #1;
          presetn = 1'b0;
          model_apb_reset();
          irq_model = '0;
          repeat (2) @(negedge pclk);
          presetn = 1'b1;
        end
        begin
          wait (presetn === 1'b0);
          repeat (delay) @(negedge clk);
          core_take(valid);
        end
      join
      stale_takes++;
      check(!valid, $sformatf("take %0d core cycles after an APB reset completed", delay));
      check(cdc_core_active === active_before, $sformatf(
            "take %0d core cycles after an APB reset changed the active copy", delay));
      check(cdc_core_levels === levels_before, $sformatf(
            "take %0d core cycles after an APB reset changed the level table", delay));
      settle();
      apb_read('h010, data);
      check(data[IRQ_TAKE_DISCARDED] === 1'b1 && data[IRQ_FRAME] === 1'b0, $sformatf(
            "IRQ_STATUS 0x%03h after a take %0d core cycles after an APB reset", data, delay));
      apb_write('h010, 32'h7FF);
      irq_model = '0;
      read_counters_exact("after a stale take");
      // Software commits again and writes ENABLE low and high
      random_textures();
      random_pending(4);
      apb_write('h008, 32'h1);
      apb_write('h004, 32'h0);
      wait (cdc_frame_enable === 1'b0);
      enable_core();
      core_take(valid);
      check(valid, $sformatf("take after re-enabling, %0d, not valid", delay));
      check_active(cfg_of(committed_model), "take after re-enabling");
      settle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic run_suite(string label);
    $display("tb_regs: %s, clk %0d ps, pclk %0d ps", label, 2 * clk_half_ps, 2 * pclk_half_ps);
    rst_n   = 1'b0;
    presetn = 1'b0;
    model_apb_reset();
    model_core_reset();
    irq_model = '0;
    repeat (4) @(negedge pclk);
    repeat (4) @(negedge clk);
    @(negedge clk) rst_n = 1'b1;
    @(negedge pclk) presetn = 1'b1;
    settle();
    test_reset_values();
    test_access_types();
    test_unmapped();
    test_strobes();
    test_commit();
    enable_core();
    test_takes(10);
    test_commit_during_take(24);
    test_take_busy_status();
    test_counters();
    test_interrupts();
    test_enable_running();
    test_core_reset_reads();
    test_apb_reset_during_take();
    test_apb_reset_before_capture();
    test_core_reset_midtraffic();
    test_core_reset_during_take();
    test_commit_split_core_reset();
    test_event_split_core_reset();
    test_apb_reset_midtraffic();
    test_apb_reset_during_read();
    test_first_cycle_after_reset();
    test_stale_take_after_apb_reset();
    test_apb_reset_at_launch();
    test_enable_first_cycle_after_reset();
    $display(
        "tb_regs: %s take %0d to %0d clk cycles (%0d pclk), counter read %0d to %0d wait states (%0d clk)",
        label, take_clk_min, take_clk_max, take_pclk_max, count_read_waits_min,
        count_read_waits_max, count_read_clk_max);
    $display(
        "tb_regs: %s COMMIT held by a take %0d times, take saw old copy %0d and new copy %0d times",
        label, commit_waited, commit_saw_old, commit_saw_new);
    $display(
        "tb_regs: %s reads across a core reset returned zero %0d and the value %0d times, %0d discards",
        label, reset_read_zero, reset_read_value, discard_seen);
    $display("tb_regs: %s %0d takes discarded by an APB reset before the capture", label,
             early_discards);
    $display("tb_regs: %s TAKE_BUSY lasts up to %0d pclk cycles", label, busy_max);
    $display("tb_regs: %s committed copy held against its load at %0d core resets", label,
             commit_split_forced);
    $display("tb_regs: %s IRQ_STATUS held against an event at %0d core resets", label,
             event_split_forced);
    $display("tb_regs: %s %0d takes asked for after an APB reset that followed ENABLE", label,
             stale_takes);
    $display("tb_regs: %s PWDATA changed in %0d read wait states", label, read_data_changes);
    $display("tb_regs: %s APB reset fell in an event launch cycle %0d times", label, launch_resets);
    $display("tb_regs: %s %0d takes after ENABLE in the first cycle after an APB reset", label,
             enable_first_takes);
    check(read_data_changes > 0, "no read wait state with a new PWDATA");
    read_data_changes   = 0;
    commit_split_forced = 0;
    stale_takes         = 0;
    launch_resets       = 0;
    enable_first_takes  = 0;
    busy_max            = 0;
    commit_waited       = 0;
    commit_saw_old      = 0;
    commit_saw_new      = 0;
    reset_read_zero     = 0;
    reset_read_value    = 0;
    discard_seen        = 0;
    early_discards      = 0;
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    // Core clock 2.7 times faster than pclk, then slower than pclk
    for (int ratio = 0; ratio < 2; ratio++) begin
      clk_half_ps          = (ratio == 0) ? 1000 : 1850;
      pclk_half_ps         = (ratio == 0) ? 2700 : 1000;
      take_clk_max         = 0;
      take_clk_min         = 1 << 30;
      take_pclk_max        = 0;
      count_read_waits_max = 0;
      count_read_waits_min = 1 << 30;
      count_read_clk_max   = 0;
      run_suite((ratio == 0) ? "pclk = clk / 2.7" : "pclk = clk * 1.85");
    end
    if (errors == 0) begin
      $display("PASS: tb_regs MAX_LAYERS=%0d, %0d checks", MAX_LAYERS, checks);
    end else begin
      $display("FAIL: tb_regs MAX_LAYERS=%0d, %0d of %0d checks failed", MAX_LAYERS, errors,
               checks);
    end
    $finish;
  end

endmodule
