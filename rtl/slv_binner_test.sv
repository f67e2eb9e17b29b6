// =============================================================================
// slv_binner_test.sv : one layer against one cell box, fixed point
// =============================================================================

module slv_binner_test
  import slv_pkg::*;
  import slv_binner_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Cover asks whether the whole box is inside, otherwise whether any of it is
    input logic          in_valid,
    input logic          in_cover,
    input layer_record_t in_record,
    input box_t          in_box,

    // Range test of a cylinder, which must also pass for its record
    input logic in_arc_listed,

    output logic               out_valid,
    output logic               out_cover,
    output logic [LAYER_W-1:0] out_layer,
    output logic               out_pass
);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [EDGE_SUM_W-1:0] edge_sum_t;

  // ---------------------------------------------------------------------------
  // Stage 0: record from the RAM into flops, for timing
  // ---------------------------------------------------------------------------
  logic          valid_s0;
  logic          cover_s0;
  logic          arc_listed_s0;
  layer_record_t record_s0;
  box_t          box_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      cover_s0      <= in_cover;
      arc_listed_s0 <= in_arc_listed;
      record_s0     <= in_record;
      box_s0        <= in_box;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: box corner per edge and the bounding box test
  // ---------------------------------------------------------------------------
  // The corner that minimises a x + b y decides separation, the one that
  // maximises it decides cover.
  logic                        valid_s1;
  logic                        cover_s1;
  logic     [LAYER_W-1:0]      layer_s1;
  logic                        cylinder_s1;
  logic                        arc_listed_s1;
  logic                        never_s1;
  logic                        opaque_s1;
  logic                        bound_apart_s1;
  edge_t    [  EDGES-1:0]      edge_s1;
  tangent_t [  EDGES-1:0][1:0] corner_s1;
  tangent_t [  EDGES-1:0]      corner_x;
  tangent_t [  EDGES-1:0]      corner_y;
  logic                        bound_apart;

  for (genvar index = 0; index < EDGES; index++) begin : g_corner
    assign corner_x[index] = ((record_s0.edge_line[index].a >= 0) != cover_s0) ?
        box_s0.x_min : box_s0.x_max;
    assign corner_y[index] = ((record_s0.edge_line[index].b >= 0) != cover_s0) ?
        box_s0.y_min : box_s0.y_max;
  end

  assign bound_apart = (record_s0.bound.x_max < box_s0.x_min) ||
                       (record_s0.bound.x_min > box_s0.x_max) ||
                       (record_s0.bound.y_max < box_s0.y_min) ||
                       (record_s0.bound.y_min > box_s0.y_max);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      cover_s1       <= cover_s0;
      layer_s1       <= record_s0.layer;
      cylinder_s1    <= record_s0.cylinder;
      arc_listed_s1  <= arc_listed_s0;
      never_s1       <= record_s0.never_listed;
      opaque_s1      <= record_s0.opaque;
      bound_apart_s1 <= bound_apart;
      edge_s1        <= record_s0.edge_line;
      for (int index = 0; index < EDGES; index++) begin
        corner_s1[index] <= {corner_x[index], corner_y[index]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial products of coefficient and corner halves
  // ---------------------------------------------------------------------------
  // Each factor splits into a signed upper and an unsigned lower half, so a
  // product is four small multiplies: [1][1], [1][0], [0][1] and [0][0] by
  // coefficient half, then corner half
  localparam int unsigned COEF_LOW_W = COEF_W / 2;
  localparam int unsigned LOW_W = TANGENT_W / 2;
  localparam int unsigned PARTIAL_W = (COEF_W - COEF_LOW_W) + (TANGENT_W - LOW_W) + 2;

  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef partial_t [1:0][1:0] partials_t;

  function automatic partials_t split_product(coef_t coef, tangent_t corner);
    partial_t  [1:0] coef_half;
    partial_t  [1:0] corner_half;
    partials_t       result;
    coef_half[1]   = partial_t'($signed(coef[COEF_W-1:COEF_LOW_W]));
    coef_half[0]   = partial_t'({1'b0, coef[COEF_LOW_W-1:0]});
    corner_half[1] = partial_t'($signed(corner[TANGENT_W-1:LOW_W]));
    corner_half[0] = partial_t'({1'b0, corner[LOW_W-1:0]});
    for (int coef_part = 0; coef_part < 2; coef_part++) begin
      for (int corner_part = 0; corner_part < 2; corner_part++) begin
        result[coef_part][corner_part] = coef_half[coef_part] * corner_half[corner_part];
      end
    end
    return result;
  endfunction

  logic                         valid_s2;
  logic                         cover_s2;
  logic      [LAYER_W-1:0]      layer_s2;
  logic                         cylinder_s2;
  logic                         arc_listed_s2;
  logic                         never_s2;
  logic                         opaque_s2;
  logic                         bound_apart_s2;
  partials_t [  EDGES-1:0][1:0] partial_s2;
  offset_t   [  EDGES-1:0]      offset_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  // Element [1] of a corner is x and [0] is y
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      cover_s2       <= cover_s1;
      layer_s2       <= layer_s1;
      cylinder_s2    <= cylinder_s1;
      arc_listed_s2  <= arc_listed_s1;
      never_s2       <= never_s1;
      opaque_s2      <= opaque_s1;
      bound_apart_s2 <= bound_apart_s1;
      for (int index = 0; index < EDGES; index++) begin
        partial_s2[index][0] <= split_product(edge_s1[index].a, corner_s1[index][1]);
        partial_s2[index][1] <= split_product(edge_s1[index].b, corner_s1[index][0]);
        offset_s2[index]     <= edge_s1[index].c;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: partial products in pairs, by coefficient half
  // ---------------------------------------------------------------------------
  logic                             valid_s3;
  logic                             cover_s3;
  logic     [LAYER_W-1:0]           layer_s3;
  logic                             cylinder_s3;
  logic                             arc_listed_s3;
  logic                             never_s3;
  logic                             opaque_s3;
  logic                             bound_apart_s3;
  product_t [  EDGES-1:0][1:0][1:0] pair_s3;
  offset_t  [  EDGES-1:0]           offset_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      cover_s3       <= cover_s2;
      layer_s3       <= layer_s2;
      cylinder_s3    <= cylinder_s2;
      arc_listed_s3  <= arc_listed_s2;
      never_s3       <= never_s2;
      opaque_s3      <= opaque_s2;
      bound_apart_s3 <= bound_apart_s2;
      for (int index = 0; index < EDGES; index++) begin
        for (int term = 0; term < 2; term++) begin
          for (int coef_part = 0; coef_part < 2; coef_part++) begin
            pair_s3[index][term][coef_part] <=
                ((product_t'(partial_s2[index][term][coef_part][1]) <<< LOW_W) +
                 product_t'(partial_s2[index][term][coef_part][0])) <<<
                (coef_part * COEF_LOW_W);
          end
        end
        offset_s3[index] <= offset_s2[index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: products
  // ---------------------------------------------------------------------------
  logic                        valid_s4;
  logic                        cover_s4;
  logic     [LAYER_W-1:0]      layer_s4;
  logic                        cylinder_s4;
  logic                        arc_listed_s4;
  logic                        never_s4;
  logic                        opaque_s4;
  logic                        bound_apart_s4;
  product_t [  EDGES-1:0][1:0] product_s4;
  offset_t  [  EDGES-1:0]      offset_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      cover_s4       <= cover_s3;
      layer_s4       <= layer_s3;
      cylinder_s4    <= cylinder_s3;
      arc_listed_s4  <= arc_listed_s3;
      never_s4       <= never_s3;
      opaque_s4      <= opaque_s3;
      bound_apart_s4 <= bound_apart_s3;
      for (int index = 0; index < EDGES; index++) begin
        for (int term = 0; term < 2; term++) begin
          product_s4[index][term] <= pair_s3[index][term][1] + pair_s3[index][term][0];
        end
        offset_s4[index] <= offset_s3[index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: edge functions
  // ---------------------------------------------------------------------------
  logic [EDGES-1:0] edge_inside;

  for (genvar index = 0; index < EDGES; index++) begin : g_edge
    edge_sum_t value;

    assign value = edge_sum_t'(product_s4[index][0]) + edge_sum_t'(product_s4[index][1]) -
                   (edge_sum_t'(offset_s4[index]) <<< POINT_FRAC_W);
    assign edge_inside[index] = value <= 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      out_cover <= cover_s4;
      out_layer <= layer_s4;
      if (cover_s4) begin
        out_pass <= opaque_s4 && !never_s4 && (&edge_inside);
      end else begin
        out_pass <= (!cylinder_s4 || arc_listed_s4) && !never_s4 && !bound_apart_s4 &&
            (&edge_inside);
      end
    end
  end

endmodule
