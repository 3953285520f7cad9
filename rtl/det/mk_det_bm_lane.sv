// Detector branch metrics of one lane

module mk_det_bm_lane
  import mk_pkg::*;
  import mk_det_pkg::*;
(
    input logic i_clk,

    // Samples k-3 to k and the use flags of the past ones, stage 2
    input logic [TAPS:0][EQ_W-1:0] i_y,
    input logic [TAPS-1:0] i_use,
    input logic i_erase,
    input logic [CONDS-1:0][LEVEL_W-1:0] i_level0,
    input logic [7:0][LEVEL_W-1:0] i_level,
    input logic [3:0][LEVEL_W-1:0] i_level3,

    // Condition fields, each from the stage that uses it
    input det_cond_t [CONDS-1:0] i_taps_cond,
    input det_cond_t [CONDS-1:0] i_weight_cond,
    input det_cond_t [CONDS-1:0] i_offset_cond,

    output logic [CONDS-1:0][BM_W-1:0] o_metric
);

  localparam int ROUNDED_W = WEIGHTED_W - METRIC_SHIFT + 1;

  // Stage 3 noise samples
  logic signed [LEVEL_W-1:0] noise0_r[CONDS];
  logic signed [LEVEL_W-1:0] noise1_r[8];
  logic signed [LEVEL_W-1:0] noise2_r[8];
  logic signed [LEVEL_W-1:0] noise3_r[4];
  logic [5:0] erase_r;

  // Stages 4 to 8
  logic signed [LEVEL_W-1:0] error0_r[CONDS];
  logic signed [PRODUCT_W-1:0] product1_r[CONDS];
  logic signed [PRODUCT_W-1:0] product2_r[CONDS];
  logic signed [PRODUCT_W-1:0] product3_r[CONDS];
  logic signed [LEVEL_W-1:0] error1_r[CONDS];
  logic signed [PREDICT_W-1:0] predict_r[CONDS];
  logic signed [ERROR_W-1:0] error_r[CONDS];
  logic [SQUARE_W-1:0] square_r[CONDS];
  logic [WEIGHTED_W-1:0] weighted_r[CONDS];

  // Scale a sample to quarter LSBs
  function automatic logic signed [LEVEL_W-1:0] quarter(logic [EQ_W-1:0] y);
    return LEVEL_W'(signed'(y)) <<< 2;
  endfunction

  // Noise of one past sample, zero when the sample is not used
  function automatic logic signed [LEVEL_W-1:0] past_noise(logic use_sample, logic [EQ_W-1:0] y,
                                                           logic [LEVEL_W-1:0] level);
    return use_sample ? quarter(y) - signed'(level) : '0;
  endfunction

  // Product of a predictor tap and a noise sample
  function automatic logic signed [PRODUCT_W-1:0] tap_product(logic [TAP_W-1:0] tap,
                                                              logic signed [LEVEL_W-1:0] noise);
    return PRODUCT_W'(signed'(tap)) * PRODUCT_W'(noise);
  endfunction

  // Prediction error, clamped to the error range, with the rounding term already in the sum
  function automatic logic signed [ERROR_W-1:0] clamp_error(logic signed [LEVEL_W-1:0] noise,
                                                            logic signed [PREDICT_W-1:0] sum);
    logic signed [PREDICT_W-1:0] error;
    error = PREDICT_W'(noise) - (sum >>> 6);
    if (error > PREDICT_W'(ERROR_MAX)) begin
      return ERROR_W'(ERROR_MAX);
    end else if (error < -PREDICT_W'(ERROR_MAX)) begin
      return -ERROR_W'(ERROR_MAX);
    end
    return ERROR_W'(error);
  endfunction

  // Metric plus offset, saturated, with the rounding term already in the weighted square
  function automatic logic [BM_W-1:0] round_metric(logic [WEIGHTED_W-1:0] weighted,
                                                   logic [OFFSET_W-1:0] offset);
    logic [ROUNDED_W-1:0] metric;
    metric = ROUNDED_W'(weighted >> METRIC_SHIFT) + ROUNDED_W'(offset);
    return (metric > ROUNDED_W'(BM_MAX)) ? BM_W'(BM_MAX) : BM_W'(metric);
  endfunction

  always_ff @(posedge i_clk) begin
    // Subtract the target levels
    for (int c = 0; c < CONDS; c++) begin
      noise0_r[c] <= quarter(i_y[TAPS]) - signed'(i_level0[c]);
    end
    for (int i = 0; i < 8; i++) begin
      noise1_r[i] <= past_noise(i_use[2], i_y[2], i_level[i]);
      noise2_r[i] <= past_noise(i_use[1], i_y[1], i_level[i]);
    end
    for (int i = 0; i < 4; i++) begin
      noise3_r[i] <= past_noise(i_use[0], i_y[0], i_level3[i]);
    end
    erase_r <= {erase_r[4:0], i_erase};

    for (int c = 0; c < CONDS; c++) begin
      // Multiply the past noise by the predictor taps
      error0_r[c] <= noise0_r[c];
      product1_r[c] <= tap_product(i_taps_cond[c].p1, noise1_r[c/2%8]);
      product2_r[c] <= tap_product(i_taps_cond[c].p2, noise2_r[c/4]);
      product3_r[c] <= tap_product(i_taps_cond[c].p3, noise3_r[c/8]);

      // Sum the prediction and its rounding term
      error1_r[c] <= error0_r[c];
      predict_r[c] <= PREDICT_W'(product1_r[c]) + PREDICT_W'(product2_r[c]) +
          PREDICT_W'(product3_r[c]) + PREDICT_W'(32);

      // Take the prediction error
      error_r[c] <= clamp_error(error1_r[c], predict_r[c]);

      // Square and weight the error, adding half an LSB of the metric
      square_r[c] <= SQUARE_W'(SQUARE_W'(error_r[c]) * SQUARE_W'(error_r[c]));
      weighted_r[c] <= WEIGHTED_W'(square_r[c]) * WEIGHTED_W'(i_weight_cond[c].weight) +
          WEIGHTED_W'(2048);

      // Round, add the offset and saturate
      o_metric[c] <= erase_r[5] ? '0 : round_metric(weighted_r[c], i_offset_cond[c].offset);
    end
  end

endmodule
