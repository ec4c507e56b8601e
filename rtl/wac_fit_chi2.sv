// Chi-square of the fitted residuals, one view per cycle.
`include "wac_assert.svh"

module wac_fit_chi2
  import wac_pkg::*;
  import wac_fit_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  layer_vals_t                 resid_i,        // u or v, at the product stage
    input  coef_t                       lever_x_i,      // at the lever stage
    input  offset_t                     offset_i,       // at the lever stage
    input  layer_vals_t                 lever_i,        // one cycle ahead of the lever stage
    input  layer_vals_t                 weight_i,       // one cycle ahead of the weight stage
    input  logic        [NumLayers-1:0] mask_i,         // at the scale stage
    input  logic                        error_valid_i,  // fitted track in the error stage
    input  logic                        scale_valid_i,  // fitted track in the scale stage
    input  logic                        rphi_i,         // r-phi view in the final sum stage
    output chi2_t                       chi2_o          // in the r-z cycle of the final sum
);

  // ==========================================================================
  // RESIDUAL DELAY
  // ==========================================================================
  layer_vals_t [ResidDelay-1:0] resid_q;

  always_ff @(posedge clk_i) begin
    resid_q[0] <= resid_i;
    for (int unsigned stage = 1; stage < ResidDelay; stage++) begin
      resid_q[stage] <= resid_q[stage-1];
    end
  end

  // ==========================================================================
  // LEVER-ARM PRODUCTS
  // ==========================================================================
  // Only bits 31:15 of a product feed round(x, 16).
  layer_vals_t                                 lever_q;
  offset_t                                     offset_q;
  logic        [NumLayers-1:0][LeverKeepW-1:0] lever_prod_q;

  prod_t       [NumLayers-1:0]                 lever_prod;

  always_comb begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      lever_prod[layer] = lever_q[layer] * lever_x_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lever_q  <= lever_i;
    offset_q <= offset_i;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      lever_prod_q[layer] <= lever_prod[layer][ProdW-1:ProdW-LeverKeepW];
    end
  end

  // ==========================================================================
  // FITTED RESIDUALS
  // ==========================================================================
  typedef logic signed [ResidRawW-1:0] error_raw_t;

  layer_vals_t                 error_q;
  error_raw_t  [NumLayers-1:0] error_raw;

  always_comb begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      logic signed [LeverKeepW-2:0] high;
      high = lever_prod_q[layer][LeverKeepW-1:1];
      error_raw[layer] = error_raw_t'(resid_q[ResidDelay-1][layer]) - error_raw_t'(offset_q)
                       - error_raw_t'(high) - error_raw_t'({1'b0, lever_prod_q[layer][0]});
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      error_q[layer] <= sat16s(wide_t'(error_raw[layer]));
    end
  end

  // ==========================================================================
  // WEIGHTED RESIDUALS
  // ==========================================================================
  // Only bits 31:9 of a product feed round(x, 10).
  layer_vals_t                                  weight_q;
  logic        [NumLayers-1:0][WeightKeepW-1:0] weighted_q;

  prod_t       [NumLayers-1:0]                  weighted;

  always_comb begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      weighted[layer] = error_q[layer] * weight_q[layer];
    end
  end

  always_ff @(posedge clk_i) begin
    weight_q <= weight_i;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      weighted_q[layer] <= weighted[layer][ProdW-1:ProdW-WeightKeepW];
    end
  end

  typedef logic signed [WeightKeepW-1:0] scaled_raw_t;

  layer_vals_t                 scaled_q;
  scaled_raw_t [NumLayers-1:0] scaled_raw;

  always_comb begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      logic signed [WeightKeepW-2:0] high;
      high = weighted_q[layer][WeightKeepW-1:1];
      scaled_raw[layer] = scaled_raw_t'(high) + scaled_raw_t'({1'b0, weighted_q[layer][0]});
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      scaled_q[layer] <= mask_i[layer] ? sat16s(wide_t'(scaled_raw[layer])) : '0;
    end
  end

  // ==========================================================================
  // SQUARES AND SUM
  // ==========================================================================
  localparam int unsigned NumSquareParts = 2;
  localparam int unsigned PerPart = NumLayers / NumSquareParts;

  square_t      [     NumLayers-1:0] square_q;
  square_part_t [NumSquareParts-1:0] square_part_q;
  chi2_sum_t                         chi2_sum;
  chi2_sum_t                         rphi_sum_q;

  prod_t        [     NumLayers-1:0] square;

  always_comb begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      square[layer] = scaled_q[layer] * scaled_q[layer];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      square_q[layer] <= square_t'(square[layer]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < NumSquareParts; part++) begin
      square_part_q[part] <= square_part_t'(square_q[PerPart*part])
                           + square_part_t'(square_q[PerPart*part+1])
                           + square_part_t'(square_q[PerPart*part+2]);
    end
  end

  // The r-phi sum is held for one cycle and added to the r-z sum. It is
  // zeroed in every other cycle, so that no view select sits in front of the
  // adder. The fit token reaches this stage with a high fanout.
  assign chi2_sum = chi2_sum_t'(square_part_q[0]) + chi2_sum_t'(square_part_q[1]) + rphi_sum_q;

  always_ff @(posedge clk_i) begin
    rphi_sum_q <= rphi_i ? chi2_sum : '0;
  end

  assign chi2_o = (chi2_sum[Chi2SumW-1:Chi2W+4] != '0) ? '1 : chi2_sum[Chi2W+3:4];

  // ==========================================================================
  // COVERS
  // ==========================================================================
  logic error_sat;
  logic scaled_sat;

  always_comb begin
    error_sat  = 1'b0;
    scaled_sat = 1'b0;
    for (int unsigned layer = 0; layer < NumLayers; layer++) begin
      error_sat  = error_sat || sat16s_hit(wide_t'(error_raw[layer]));
      scaled_sat = scaled_sat || (mask_i[layer] && sat16s_hit(wide_t'(scaled_raw[layer])));
    end
  end

  `WAC_COVER(FitErrorSat, error_valid_i && error_sat)
  `WAC_COVER(FitWeightedSat, scale_valid_i && scaled_sat)

endmodule
