// =============================================================================
// slv_binner_pack.sv : culling, four kept layers, drops and lane packing
// =============================================================================

module slv_binner_pack
  import slv_pkg::*;
  import slv_binner_pkg::*;
#(
    parameter int unsigned LANES_PER_EYE = 4
) (
    input logic clk,
    input logic rst_n,

    // Test results of one cell, by layer index
    input logic                   in_valid,
    input logic                   in_first_cell,
    input logic [LAYER_LIMIT-1:0] in_listed,
    input logic [LAYER_LIMIT-1:0] in_cover,

    output logic                 out_valid,
    output slv_cell_list_t       out_list,
    output logic           [3:0] out_drops
);

  localparam int unsigned COUNT_W = $clog2(LAYER_LIMIT + 1);

  typedef logic [LANE_W-1:0] lane_t;

  // ---------------------------------------------------------------------------
  // Stage 1: cull below the highest covering opaque quad
  // ---------------------------------------------------------------------------
  logic                   valid_s1;
  logic                   first_s1;
  logic [LAYER_LIMIT-1:0] survivors_s1;
  logic [LAYER_LIMIT-1:0] survivors;

  always_comb begin
    survivors = in_listed;
    for (int layer = 0; layer < LAYER_LIMIT; layer++) begin
      if (in_cover[layer] && in_listed[layer]) begin
        survivors = in_listed & ~((LAYER_LIMIT'(1) << layer) - LAYER_LIMIT'(1));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      survivors_s1 <= survivors;
      first_s1     <= in_first_cell;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: keep the four highest, count the rest
  // ---------------------------------------------------------------------------
  logic                   valid_s2;
  logic                   first_s2;
  logic [LAYER_LIMIT-1:0] kept_s2;
  logic [            3:0] drops_s2;
  logic [LAYER_LIMIT-1:0] kept;
  logic [    COUNT_W-1:0] above;
  logic [    COUNT_W-1:0] dropped;

  always_comb begin
    kept    = '0;
    above   = '0;
    dropped = '0;
    for (int layer = LAYER_LIMIT - 1; layer >= 0; layer--) begin
      if (survivors_s1[layer]) begin
        if (above < COUNT_W'(KEEP_LIMIT)) begin
          kept[layer] = 1'b1;
        end else begin
          dropped = dropped + COUNT_W'(1);
        end
        above = above + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      kept_s2  <= kept;
      drops_s2 <= 4'(dropped);
      first_s2 <= first_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: back to front order
  // ---------------------------------------------------------------------------
  logic                                valid_s3;
  logic                                first_s3;
  logic [            3:0]              drops_s3;
  logic [ KEEP_LIMIT-1:0]              rank_valid_s3;
  logic [ KEEP_LIMIT-1:0][LAYER_W-1:0] rank_layer_s3;
  logic [            2:0]              rank_count_s3;
  logic [ KEEP_LIMIT-1:0]              rank_valid;
  logic [ KEEP_LIMIT-1:0][LAYER_W-1:0] rank_layer;
  logic [            2:0]              rank_count;

  // A kept layer's rank is the number of kept layers below it, counted for
  // every layer at once rather than along a chain, for timing
  logic [LAYER_LIMIT-1:0][        2:0] below;

  always_comb begin
    for (int layer = 0; layer < LAYER_LIMIT; layer++) begin
      below[layer] = 3'($countones(kept_s2 & ((LAYER_LIMIT'(1) << layer) - LAYER_LIMIT'(1))));
    end
    rank_valid = '0;
    rank_layer = '0;
    for (int rank = 0; rank < KEEP_LIMIT; rank++) begin
      for (int layer = 0; layer < LAYER_LIMIT; layer++) begin
        if (kept_s2[layer] && (below[layer] == 3'(rank))) begin
          rank_valid[rank] = 1'b1;
          rank_layer[rank] = rank_layer[rank] | LAYER_W'(layer);
        end
      end
    end
    rank_count = 3'($countones(kept_s2));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      first_s3      <= first_s2;
      drops_s3      <= drops_s2;
      rank_valid_s3 <= rank_valid;
      rank_layer_s3 <= rank_layer;
      rank_count_s3 <= rank_count;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: each layer's lane in the cell to the left
  // ---------------------------------------------------------------------------
  logic                                 valid_s4;
  logic                                 first_s4;
  logic  [            3:0]              drops_s4;
  logic  [ KEEP_LIMIT-1:0]              rank_valid_s4;
  logic  [ KEEP_LIMIT-1:0][LAYER_W-1:0] rank_layer_s4;
  logic  [            2:0]              rank_count_s4;
  logic  [ KEEP_LIMIT-1:0]              left_valid_s4;
  lane_t [ KEEP_LIMIT-1:0]              left_lane_s4;
  logic  [LAYER_LIMIT-1:0]              left_valid_q;
  lane_t [LAYER_LIMIT-1:0]              left_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  // The cell to the left finished its stage 5 long before this cell's stage 4
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      first_s4      <= first_s3;
      drops_s4      <= drops_s3;
      rank_valid_s4 <= rank_valid_s3;
      rank_layer_s4 <= rank_layer_s3;
      rank_count_s4 <= rank_count_s3;
      for (int rank = 0; rank < KEEP_LIMIT; rank++) begin
        left_valid_s4[rank] <= left_valid_q[rank_layer_s3[rank]];
        left_lane_s4[rank]  <= left_lane_q[rank_layer_s3[rank]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: passes and lanes
  // ---------------------------------------------------------------------------
  // A layer keeps its lane from the cell to the left when that lane is free
  // in its pass, and the others fill the free lanes in rank order.
  logic           [KEEP_LIMIT-1:0]                 rank_pass;
  lane_t          [KEEP_LIMIT-1:0]                 rank_lane;
  logic           [KEEP_LIMIT-1:0]                 rank_placed;
  logic           [PASS_LIMIT-1:0][LANE_LIMIT-1:0] lane_taken;
  slv_cell_list_t                                  list;

  always_comb begin
    for (int rank = 0; rank < KEEP_LIMIT; rank++) begin
      rank_pass[rank] = rank >= LANES_PER_EYE;
    end

    // Lanes held over from the cell to the left
    lane_taken  = '0;
    rank_lane   = '0;
    rank_placed = '0;
    for (int rank = 0; rank < KEEP_LIMIT; rank++) begin
      if (rank_valid_s4[rank] && !first_s4 && left_valid_s4[rank] &&
          (32'(left_lane_s4[rank]) < LANES_PER_EYE) &&
          !lane_taken[rank_pass[rank]][left_lane_s4[rank]]) begin
        rank_lane[rank] = left_lane_s4[rank];
        rank_placed[rank] = 1'b1;
        lane_taken[rank_pass[rank]][left_lane_s4[rank]] = 1'b1;
      end
    end

    // Free lanes in order for the rest
    for (int rank = 0; rank < KEEP_LIMIT; rank++) begin
      if (rank_valid_s4[rank] && !rank_placed[rank]) begin
        for (int lane = LANES_PER_EYE - 1; lane >= 0; lane--) begin
          if (!lane_taken[rank_pass[rank]][lane]) begin
            rank_lane[rank] = LANE_W'(lane);
          end
        end
        lane_taken[rank_pass[rank]][rank_lane[rank]] = 1'b1;
      end
    end

    list          = '0;
    list.two_pass = rank_count_s4 > 3'(LANES_PER_EYE);
    for (int rank = 0; rank < KEEP_LIMIT; rank++) begin
      if (rank_valid_s4[rank]) begin
        list.job[rank_pass[rank]][rank_lane[rank]].valid = 1'b1;
        list.job[rank_pass[rank]][rank_lane[rank]].layer = rank_layer_s4[rank];
        list.job[rank_pass[rank]][rank_lane[rank]].rank  = RANK_W'(rank);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_valid_q <= '0;
    end else if (valid_s4) begin
      left_valid_q <= '0;
      for (int rank = 0; rank < KEEP_LIMIT; rank++) begin
        if (rank_valid_s4[rank]) begin
          left_valid_q[rank_layer_s4[rank]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      for (int rank = 0; rank < KEEP_LIMIT; rank++) begin
        if (rank_valid_s4[rank]) begin
          left_lane_q[rank_layer_s4[rank]] <= rank_lane[rank];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_drops <= '0;
    end else begin
      out_valid <= valid_s4;
      out_drops <= valid_s4 ? drops_s4 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      out_list <= list;
    end
  end

endmodule
