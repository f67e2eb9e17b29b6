// =============================================================================
// slv_fp_log2.sv : FP32 magnitude to fixed-point log2
// =============================================================================

// The sign is ignored. Zero gives the most negative code, infinity and NaN
// the most positive.
module slv_fp_log2
  import slv_fp_pkg::*;
#(
    parameter int unsigned INT_W  = 9,
    parameter int unsigned FRAC_W = 8,
    parameter int unsigned WIDTH  = INT_W + FRAC_W
) (
    input  logic                       clk,
    input  logic                       en,
    input  slv_pkg::fp32_t             a,
    output logic signed    [WIDTH-1:0] y
);

  localparam int unsigned INDEX_W = 6;
  localparam int unsigned ENTRY_W = 8;

  // Entry i is round(256 * log2(1 + (i + 0.5) / 64))
  localparam logic [ENTRY_W-1:0] LOG_TABLE[2**INDEX_W] = '{
      8'd3,
      8'd9,
      8'd14,
      8'd20,
      8'd25,
      8'd30,
      8'd36,
      8'd41,
      8'd46,
      8'd51,
      8'd56,
      8'd61,
      8'd66,
      8'd71,
      8'd75,
      8'd80,
      8'd85,
      8'd89,
      8'd94,
      8'd98,
      8'd103,
      8'd107,
      8'd111,
      8'd116,
      8'd120,
      8'd124,
      8'd128,
      8'd132,
      8'd136,
      8'd140,
      8'd144,
      8'd148,
      8'd152,
      8'd155,
      8'd159,
      8'd163,
      8'd167,
      8'd170,
      8'd174,
      8'd178,
      8'd181,
      8'd185,
      8'd188,
      8'd192,
      8'd195,
      8'd198,
      8'd202,
      8'd205,
      8'd208,
      8'd212,
      8'd215,
      8'd218,
      8'd221,
      8'd224,
      8'd228,
      8'd231,
      8'd234,
      8'd237,
      8'd240,
      8'd243,
      8'd246,
      8'd249,
      8'd252,
      8'd255
  };

  logic signed [  INT_W-1:0] characteristic;
  logic        [ENTRY_W-1:0] mantissa;

  assign characteristic = INT_W'($signed({1'b0, a[30:23]}) - 9'sd127);
  assign mantissa = LOG_TABLE[a[22-:INDEX_W]];

  always_ff @(posedge clk) begin
    if (en) begin
      if (fp_is_zero(a)) begin
        y <= {1'b1, (WIDTH - 1)'(0)};
      end else if (a[30:23] == '1) begin
        y <= {1'b0, {(WIDTH - 1) {1'b1}}};
      end else begin
        y <= {characteristic, FRAC_W'({mantissa, 8'd0} >> (16 - FRAC_W))};
      end
    end
  end

endmodule
