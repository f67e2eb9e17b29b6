// =============================================================================
// slv_regs.sv : APB4 registers and layer table
// =============================================================================

module slv_regs
  import slv_pkg::*;
#(
    parameter int unsigned MAX_LAYERS = 16
) (
    input logic pclk,
    input logic presetn,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,
    output logic                  irq,

    // Configuration crossing
    output slv_cfg_t                 regs_cdc_committed,
    output logic                     regs_cdc_enable,
    input  logic                     cdc_regs_take_busy,
    output logic                     regs_cdc_count_req,
    output logic     [          3:0] regs_cdc_count_index,
    input  logic                     cdc_regs_count_ack,
    input  logic     [COUNTER_W-1:0] cdc_regs_count_value,
    input  logic                     cdc_regs_core_ready,
    input  logic                     cdc_regs_running,
    input  logic     [ IRQ_BITS-1:0] cdc_regs_event
);

  // ---------------------------------------------------------------------------
  // Map
  // ---------------------------------------------------------------------------
  localparam int unsigned WORD_W = APB_ADDR_W - 2;
  localparam int unsigned LAYER_INDEX_W = APB_ADDR_W - 7;
  localparam int unsigned LAYER_WORD_W = 4;
  localparam int unsigned LAYER_SELECT_W = (MAX_LAYERS > 1) ? $clog2(MAX_LAYERS) : 1;

  localparam logic [WORD_W-1:0] WORD_ID = REG_ID[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_CTRL = REG_CTRL[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_COMMIT = REG_COMMIT[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_STATUS = REG_STATUS[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_STATUS = REG_IRQ_STATUS[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_IRQ_ENABLE = REG_IRQ_ENABLE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_DISPLAY_SIZE = REG_DISPLAY_SIZE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_V_TOTAL = REG_V_TOTAL[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LEAD_LINES = REG_LEAD_LINES[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_LEAD_CYCLES = REG_LEAD_CYCLES[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_POSE_WINDOW = REG_POSE_WINDOW[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_BACKGROUND = REG_BACKGROUND[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_GRID_LEFT_LO = REG_GRID_BASE_LEFT_LO[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_GRID_LEFT_HI = REG_GRID_BASE_LEFT_HI[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_GRID_RIGHT_LO = REG_GRID_BASE_RIGHT_LO[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_GRID_RIGHT_HI = REG_GRID_BASE_RIGHT_HI[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_EYE_LEFT = REG_EYE_POSITION_LEFT[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_EYE_RIGHT = REG_EYE_POSITION_RIGHT[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] WORD_COUNTER = REG_COUNTER_BASE[APB_ADDR_W-1:2];
  localparam logic [WORD_W-1:0] POSITION_WORDS = WORD_W'(3);

  typedef enum logic [3:0] {
    ACCESS_NONE,
    ACCESS_ID,
    ACCESS_CTRL,
    ACCESS_COMMIT,
    ACCESS_STATUS,
    ACCESS_IRQ_STATUS,
    ACCESS_IRQ_ENABLE,
    ACCESS_GLOBAL,
    ACCESS_COUNTER,
    ACCESS_LAYER
  } access_kind_e;

  // ---------------------------------------------------------------------------
  // Word packing of the shadowed registers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] position_word(slv_vec3_t position, logic [WORD_W-1:0] index);
    unique case (index)
      WORD_W'(0): return position.x;
      WORD_W'(1): return position.y;
      WORD_W'(2): return position.z;
      default: return '0;
    endcase
  endfunction

  function automatic slv_vec3_t position_write(slv_vec3_t position, logic [WORD_W-1:0] index,
                                               logic [31:0] data);
    slv_vec3_t result = position;
    unique case (index)
      WORD_W'(0): result.x = data;
      WORD_W'(1): result.y = data;
      WORD_W'(2): result.z = data;
      default: ;
    endcase
    return result;
  endfunction

  // Address bits 31:7 sit in the low word and bits 39:32 in the high word
  function automatic logic [31:0] base_word(logic [LINE_ADDR_W-1:0] base, logic high);
    return high ? {24'd0, base[LINE_ADDR_W-1:25]} : {base[24:0], 7'd0};
  endfunction

  function automatic logic [31:0] global_word(slv_global_cfg_t cfg, logic [WORD_W-1:0] word);
    logic [31:0] data = '0;
    if (word == WORD_DISPLAY_SIZE) begin
      data[11:0]  = cfg.width;
      data[27:16] = cfg.height;
    end else if (word == WORD_V_TOTAL) begin
      data[11:0] = cfg.v_total;
    end else if (word == WORD_LEAD_LINES) begin
      data[7:0] = cfg.lead_lines;
    end else if (word == WORD_LEAD_CYCLES) begin
      data[15:0] = cfg.lead_cycles;
    end else if (word == WORD_POSE_WINDOW) begin
      data[15:0] = cfg.pose_window;
    end else if (word == WORD_BACKGROUND) begin
      data[PIXEL_W-1:0] = cfg.background;
    end else if (word == WORD_GRID_LEFT_LO) begin
      data = base_word(cfg.grid_base[0], 1'b0);
    end else if (word == WORD_GRID_LEFT_HI) begin
      data = base_word(cfg.grid_base[0], 1'b1);
    end else if (word == WORD_GRID_RIGHT_LO) begin
      data = base_word(cfg.grid_base[1], 1'b0);
    end else if (word == WORD_GRID_RIGHT_HI) begin
      data = base_word(cfg.grid_base[1], 1'b1);
    end else if ((word >= WORD_EYE_LEFT) && (word < WORD_EYE_LEFT + POSITION_WORDS)) begin
      data = position_word(cfg.eye_position[0], word - WORD_EYE_LEFT);
    end else if ((word >= WORD_EYE_RIGHT) && (word < WORD_EYE_RIGHT + POSITION_WORDS)) begin
      data = position_word(cfg.eye_position[1], word - WORD_EYE_RIGHT);
    end
    return data;
  endfunction

  function automatic slv_global_cfg_t global_write(slv_global_cfg_t cfg, logic [WORD_W-1:0] word,
                                                   logic [31:0] data);
    slv_global_cfg_t result = cfg;
    if (word == WORD_DISPLAY_SIZE) begin
      result.width  = data[11:0];
      result.height = data[27:16];
    end else if (word == WORD_V_TOTAL) begin
      result.v_total = data[11:0];
    end else if (word == WORD_LEAD_LINES) begin
      result.lead_lines = data[7:0];
    end else if (word == WORD_LEAD_CYCLES) begin
      result.lead_cycles = data[15:0];
    end else if (word == WORD_POSE_WINDOW) begin
      result.pose_window = data[15:0];
    end else if (word == WORD_BACKGROUND) begin
      result.background = data[PIXEL_W-1:0];
    end else if (word == WORD_GRID_LEFT_LO) begin
      result.grid_base[0][24:0] = data[31:7];
    end else if (word == WORD_GRID_LEFT_HI) begin
      result.grid_base[0][LINE_ADDR_W-1:25] = data[7:0];
    end else if (word == WORD_GRID_RIGHT_LO) begin
      result.grid_base[1][24:0] = data[31:7];
    end else if (word == WORD_GRID_RIGHT_HI) begin
      result.grid_base[1][LINE_ADDR_W-1:25] = data[7:0];
    end else if ((word >= WORD_EYE_LEFT) && (word < WORD_EYE_LEFT + POSITION_WORDS)) begin
      result.eye_position[0] = position_write(cfg.eye_position[0], word - WORD_EYE_LEFT, data);
    end else if ((word >= WORD_EYE_RIGHT) && (word < WORD_EYE_RIGHT + POSITION_WORDS)) begin
      result.eye_position[1] = position_write(cfg.eye_position[1], word - WORD_EYE_RIGHT, data);
    end
    return result;
  endfunction

  function automatic logic [31:0] layer_word(slv_layer_cfg_t layer, logic [LAYER_WORD_W-1:0] word);
    logic [31:0] data = '0;
    unique case (word)
      LAYER_WORD_W'(LAYER_CTRL): begin
        data[0]     = layer.enable;
        data[1]     = layer.cylinder;
        data[2]     = layer.head_locked;
        data[4:3]   = layer.eye_mask;
        data[5]     = layer.straight_alpha;
        data[6]     = layer.use_alpha;
        data[9:8]   = layer.format;
        data[19:16] = layer.levels;
        data[31:24] = layer.lod_bias;
      end
      LAYER_WORD_W'(LAYER_QUAT + 0):    data = layer.pose.orientation.x;
      LAYER_WORD_W'(LAYER_QUAT + 1):    data = layer.pose.orientation.y;
      LAYER_WORD_W'(LAYER_QUAT + 2):    data = layer.pose.orientation.z;
      LAYER_WORD_W'(LAYER_QUAT + 3):    data = layer.pose.orientation.w;
      LAYER_WORD_W'(LAYER_POS + 0):     data = layer.pose.position.x;
      LAYER_WORD_W'(LAYER_POS + 1):     data = layer.pose.position.y;
      LAYER_WORD_W'(LAYER_POS + 2):     data = layer.pose.position.z;
      LAYER_WORD_W'(LAYER_GEOM + 0):    data = layer.size_a;
      LAYER_WORD_W'(LAYER_GEOM + 1):    data = layer.size_b;
      LAYER_WORD_W'(LAYER_GEOM + 2):    data = layer.size_c;
      LAYER_WORD_W'(LAYER_TEX_BASE_LO): data = base_word(layer.tex_base, 1'b0);
      LAYER_WORD_W'(LAYER_TEX_BASE_HI): data = base_word(layer.tex_base, 1'b1);
      LAYER_WORD_W'(LAYER_TEX_SIZE): begin
        data[TEX_DIM_W-1:0] = layer.tex_width;
        data[16+:TEX_DIM_W] = layer.tex_height;
      end
      default:                          data = '0;
    endcase
    return data;
  endfunction

  function automatic slv_layer_cfg_t layer_write(slv_layer_cfg_t layer,
                                                 logic [LAYER_WORD_W-1:0] word, logic [31:0] data);
    slv_layer_cfg_t result = layer;
    unique case (word)
      LAYER_WORD_W'(LAYER_CTRL): begin
        result.enable         = data[0];
        result.cylinder       = data[1];
        result.head_locked    = data[2];
        result.eye_mask       = data[4:3];
        result.straight_alpha = data[5];
        result.use_alpha      = data[6];
        result.format         = slv_format_e'(data[9:8]);
        result.levels         = data[19:16];
        result.lod_bias       = data[31:24];
      end
      LAYER_WORD_W'(LAYER_QUAT + 0): result.pose.orientation.x = data;
      LAYER_WORD_W'(LAYER_QUAT + 1): result.pose.orientation.y = data;
      LAYER_WORD_W'(LAYER_QUAT + 2): result.pose.orientation.z = data;
      LAYER_WORD_W'(LAYER_QUAT + 3): result.pose.orientation.w = data;
      LAYER_WORD_W'(LAYER_POS + 0): result.pose.position.x = data;
      LAYER_WORD_W'(LAYER_POS + 1): result.pose.position.y = data;
      LAYER_WORD_W'(LAYER_POS + 2): result.pose.position.z = data;
      LAYER_WORD_W'(LAYER_GEOM + 0): result.size_a = data;
      LAYER_WORD_W'(LAYER_GEOM + 1): result.size_b = data;
      LAYER_WORD_W'(LAYER_GEOM + 2): result.size_c = data;
      LAYER_WORD_W'(LAYER_TEX_BASE_LO): result.tex_base[24:0] = data[31:7];
      LAYER_WORD_W'(LAYER_TEX_BASE_HI): result.tex_base[LINE_ADDR_W-1:25] = data[7:0];
      LAYER_WORD_W'(LAYER_TEX_SIZE): begin
        result.tex_width  = data[TEX_DIM_W-1:0];
        result.tex_height = data[16+:TEX_DIM_W];
      end
      default: ;
    endcase
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                                 ctrl_enable_q;
  logic            [      IRQ_BITS-1:0] irq_status_q;
  logic            [      IRQ_BITS-1:0] irq_enable_q;
  slv_global_cfg_t                      pending_global_q;
  slv_layer_cfg_t  [    MAX_LAYERS-1:0] pending_layer_q;
  slv_global_cfg_t                      committed_global_q;
  slv_layer_cfg_t  [    MAX_LAYERS-1:0] committed_layer_q;

  // ---------------------------------------------------------------------------
  // Setup phase decode and read
  // ---------------------------------------------------------------------------
  // The address is decoded and the read word fetched in the setup phase, so
  // the access phase sees registered values only.
  logic                                 setup_phase;
  logic                                 access_phase;
  logic            [        WORD_W-1:0] setup_word;
  logic            [ LAYER_INDEX_W-1:0] setup_layer;
  logic            [  LAYER_WORD_W-1:0] setup_layer_word;
  logic            [LAYER_SELECT_W-1:0] setup_layer_select;
  access_kind_e                         setup_kind;
  logic                                 setup_read_only;
  logic            [              31:0] setup_data;
  slv_layer_cfg_t                       setup_layer_cfg;
  logic            [               3:0] setup_counter;

  assign setup_phase        = apb_psel && !apb_penable;
  assign access_phase       = apb_psel && apb_penable;

  assign setup_word         = apb_paddr[APB_ADDR_W-1:2];
  assign setup_layer        = apb_paddr[APB_ADDR_W-2:6];
  assign setup_layer_word   = apb_paddr[5:2];
  assign setup_layer_select = setup_layer[LAYER_SELECT_W-1:0];
  assign setup_counter      = 4'(setup_word - WORD_COUNTER);

  always_comb begin
    setup_kind = ACCESS_NONE;
    if (apb_paddr[APB_ADDR_W-1]) begin
      if (setup_layer < LAYER_INDEX_W'(MAX_LAYERS)) begin
        setup_kind = ACCESS_LAYER;
      end
    end else if (setup_word == WORD_ID) begin
      setup_kind = ACCESS_ID;
    end else if (setup_word == WORD_CTRL) begin
      setup_kind = ACCESS_CTRL;
    end else if (setup_word == WORD_COMMIT) begin
      setup_kind = ACCESS_COMMIT;
    end else if (setup_word == WORD_STATUS) begin
      setup_kind = ACCESS_STATUS;
    end else if (setup_word == WORD_IRQ_STATUS) begin
      setup_kind = ACCESS_IRQ_STATUS;
    end else if (setup_word == WORD_IRQ_ENABLE) begin
      setup_kind = ACCESS_IRQ_ENABLE;
    end else if (((setup_word >= WORD_DISPLAY_SIZE) && (setup_word <= WORD_BACKGROUND))
                 || ((setup_word >= WORD_GRID_LEFT_LO) && (setup_word <= WORD_GRID_RIGHT_HI))
                 || ((setup_word >= WORD_EYE_LEFT) && (setup_word < WORD_EYE_LEFT + POSITION_WORDS))
                 || ((setup_word >= WORD_EYE_RIGHT) && (setup_word < WORD_EYE_RIGHT + POSITION_WORDS))) begin
      setup_kind = ACCESS_GLOBAL;
    end else if ((setup_word >= WORD_COUNTER) && (setup_word < WORD_COUNTER + WORD_W'(COUNTERS))) begin
      setup_kind = ACCESS_COUNTER;
    end
  end

  assign setup_read_only = (setup_kind == ACCESS_ID) || (setup_kind == ACCESS_STATUS)
                           || (setup_kind == ACCESS_COUNTER);

  // A counter read while the core is down and the crossing idle is answered
  // here with zero, so its access phase needs no wait state
  logic count_zero;

  assign count_zero = !apb_pwrite && (setup_kind == ACCESS_COUNTER) && !cdc_regs_core_ready
                      && !regs_cdc_count_req && !cdc_regs_count_ack;

  always_comb begin
    setup_layer_cfg = pending_layer_q[0];
    for (int layer = 0; layer < MAX_LAYERS; layer++) begin
      if (setup_layer_select == LAYER_SELECT_W'(layer)) begin
        setup_layer_cfg = pending_layer_q[layer];
      end
    end
  end

  always_comb begin
    setup_data = '0;
    unique case (setup_kind)
      ACCESS_ID: setup_data = BLOCK_ID;
      ACCESS_CTRL: setup_data[0] = ctrl_enable_q;
      ACCESS_STATUS: setup_data[2:0] = {cdc_regs_take_busy, cdc_regs_running, cdc_regs_core_ready};
      ACCESS_IRQ_STATUS: setup_data[IRQ_BITS-1:0] = irq_status_q;
      ACCESS_IRQ_ENABLE: setup_data[IRQ_BITS-1:0] = irq_enable_q;
      ACCESS_GLOBAL: setup_data = global_word(pending_global_q, setup_word);
      ACCESS_LAYER: setup_data = layer_word(setup_layer_cfg, setup_layer_word);
      default: setup_data = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Access phase
  // ---------------------------------------------------------------------------
  access_kind_e                      kind_q;
  logic                              error_q;
  logic         [              31:0] data_q;
  logic         [        WORD_W-1:0] word_q;
  logic         [LAYER_SELECT_W-1:0] layer_q;
  logic         [  LAYER_WORD_W-1:0] layer_word_q;
  logic         [               3:0] counter_q;
  logic                              count_zero_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      kind_q       <= ACCESS_NONE;
      error_q      <= 1'b0;
      data_q       <= '0;
      word_q       <= '0;
      layer_q      <= '0;
      layer_word_q <= '0;
      counter_q    <= '0;
      count_zero_q <= 1'b0;
    end else if (setup_phase) begin
      kind_q       <= setup_kind;
      error_q      <= (setup_kind == ACCESS_NONE) || (apb_pwrite && setup_read_only);
      data_q       <= setup_data;
      word_q       <= setup_word;
      layer_q      <= setup_layer_select;
      layer_word_q <= setup_layer_word;
      counter_q    <= setup_counter;
      count_zero_q <= count_zero;
    end
  end

  logic [31:0] byte_mask;
  logic [31:0] merged_data;
  logic        write_fire;
  logic        commit_request;
  logic        commit_fire;
  logic        counter_read;
  logic        counter_answered;
  logic        counter_done;

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      byte_mask[8*lane+:8] = {8{apb_pstrb[lane]}};
    end
  end

  assign merged_data      = (data_q & ~byte_mask) | (apb_pwdata & byte_mask);
  assign write_fire       = access_phase && apb_pwrite && !error_q;

  assign commit_request   = write_fire && (kind_q == ACCESS_COMMIT) && merged_data[0];
  assign commit_fire      = commit_request && !cdc_regs_take_busy;
  assign counter_read     = access_phase && !apb_pwrite && (kind_q == ACCESS_COUNTER);
  assign counter_answered = regs_cdc_count_req && cdc_regs_count_ack;
  assign counter_done     = counter_read && (count_zero_q || counter_answered);

  always_comb begin
    apb_pready = 1'b1;
    if (commit_request && cdc_regs_take_busy) begin
      apb_pready = 1'b0;
    end else if (counter_read && !counter_done) begin
      apb_pready = 1'b0;
    end
  end

  assign apb_pslverr = access_phase && apb_pready && error_q;

  always_comb begin
    apb_prdata = '0;
    if (access_phase && !apb_pwrite && !error_q) begin
      if (kind_q != ACCESS_COUNTER) begin
        apb_prdata = data_q;
      end else if (!count_zero_q) begin
        apb_prdata = cdc_regs_count_value;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter read request
  // ---------------------------------------------------------------------------
  // A request is raised from the setup phase when the previous handshake is
  // over, or later in the access phase once its acknowledge has fallen.
  logic count_start;

  assign count_start = !regs_cdc_count_req && !cdc_regs_count_ack
                       && ((setup_phase && !apb_pwrite && (setup_kind == ACCESS_COUNTER) && !count_zero)
                           || (counter_read && !count_zero_q));

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      regs_cdc_count_req <= 1'b0;
    end else if (count_start || counter_done) begin
      regs_cdc_count_req <= count_start;
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      regs_cdc_count_index <= '0;
    end else if (count_start) begin
      regs_cdc_count_index <= setup_phase ? setup_counter : counter_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Control and interrupt registers
  // ---------------------------------------------------------------------------
  logic [IRQ_BITS-1:0] irq_clear;
  logic [IRQ_BITS-1:0] irq_status_d;
  logic [IRQ_BITS-1:0] irq_enable_d;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      ctrl_enable_q <= 1'b0;
    end else if (write_fire && (kind_q == ACCESS_CTRL)) begin
      ctrl_enable_q <= merged_data[0];
    end
  end

  assign irq_clear = (write_fire && (kind_q == ACCESS_IRQ_STATUS))
                     ? (apb_pwdata[IRQ_BITS-1:0] & byte_mask[IRQ_BITS-1:0]) : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | cdc_regs_event;
  assign irq_enable_d = (write_fire && (kind_q == ACCESS_IRQ_ENABLE))
                        ? merged_data[IRQ_BITS-1:0] : irq_enable_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq          <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq          <= |(irq_status_d & irq_enable_d);
    end
  end

  assign regs_cdc_enable = ctrl_enable_q;

  // ---------------------------------------------------------------------------
  // Pending and committed copies
  // ---------------------------------------------------------------------------
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      pending_global_q <= GLOBAL_CFG_RESET;
    end else if (write_fire && (kind_q == ACCESS_GLOBAL)) begin
      pending_global_q <= global_write(pending_global_q, word_q, merged_data);
    end
  end

  for (genvar layer = 0; layer < MAX_LAYERS; layer++) begin : g_layer
    always_ff @(posedge pclk or negedge presetn) begin
      if (!presetn) begin
        pending_layer_q[layer] <= '0;
      end else if (write_fire && (kind_q == ACCESS_LAYER) && (layer_q == LAYER_SELECT_W'(layer))) begin
        pending_layer_q[layer] <= layer_write(pending_layer_q[layer], layer_word_q, merged_data);
      end
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      committed_global_q <= GLOBAL_CFG_RESET;
      committed_layer_q  <= '0;
    end else if (commit_fire) begin
      committed_global_q <= pending_global_q;
      committed_layer_q  <= pending_layer_q;
    end
  end

  always_comb begin
    regs_cdc_committed                       = '0;
    regs_cdc_committed.general               = committed_global_q;
    regs_cdc_committed.layer[MAX_LAYERS-1:0] = committed_layer_q;
  end

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{apb_pprot, apb_paddr[1:0]};

endmodule
