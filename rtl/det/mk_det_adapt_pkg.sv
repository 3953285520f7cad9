// Detector adaptation fields and widths

package mk_det_adapt_pkg;

  import mk_det_pkg::*;

  // Working values with their extra fraction bits
  localparam int ADAPT_FRAC = 8;
  localparam int PRED_ACC_W = TAP_W + ADAPT_FRAC;
  localparam int BIAS_ACC_W = BIAS_W + ADAPT_FRAC;

  // Gradient products and their sums per condition
  localparam int GRAD_W = 20;
  localparam int DSUM_W = 24;
  localparam int ESUM_W = 16;

  // Delay of the samples to meet the detector's LLRs
  localparam int SAMPLE_DEPTH = LATENCY;

  // Beats from a beat's decisions to the update that uses them
  localparam int UPDATE_LAG = 7;

  // Predictor taps and bias of one condition as the gradient stages use them
  typedef struct packed {
    logic [BIAS_W-1:0]          bias;
    logic [TAPS-1:0][TAP_W-1:0] p;
  } adapt_cond_t;

  // Row 23 fields
  typedef struct packed {
    logic       freeze_bias;
    logic       freeze_pred;
    logic [3:0] mu_bias;
    logic [3:0] mu_pred;
  } adapt_ctrl_t;

  // Rounding constant of a right shift
  function automatic logic [15:0] round_half(input logic [3:0] shift);
    return (shift == 4'd0) ? 16'd0 : 16'(1) << (shift - 4'd1);
  endfunction

  // Add a shifted step and saturate to the accumulator width
  function automatic logic signed [PRED_ACC_W-1:0] pred_step(
      input logic signed [PRED_ACC_W-1:0] acc, input logic signed [DSUM_W-1:0] step,
      input logic [3:0] shift);
    logic signed [DSUM_W:0] sum;
    sum = (DSUM_W + 1)'(acc) + (DSUM_W + 1)'(step >>> shift);
    if (sum > (DSUM_W + 1)'((1 << (PRED_ACC_W - 1)) - 1)) begin
      return PRED_ACC_W'((1 << (PRED_ACC_W - 1)) - 1);
    end else if (sum < -(DSUM_W + 1)'(1 << (PRED_ACC_W - 1))) begin
      return PRED_ACC_W'(-(1 << (PRED_ACC_W - 1)));
    end
    return PRED_ACC_W'(sum);
  endfunction

  function automatic logic signed [BIAS_ACC_W-1:0] bias_step(
      input logic signed [BIAS_ACC_W-1:0] acc, input logic signed [ESUM_W-1:0] step,
      input logic [3:0] shift);
    logic signed [BIAS_ACC_W:0] sum;
    sum = (BIAS_ACC_W + 1)'(acc) + (BIAS_ACC_W + 1)'(step >>> shift);
    if (sum > (BIAS_ACC_W + 1)'((1 << (BIAS_ACC_W - 1)) - 1)) begin
      return BIAS_ACC_W'((1 << (BIAS_ACC_W - 1)) - 1);
    end else if (sum < -(BIAS_ACC_W + 1)'(1 << (BIAS_ACC_W - 1))) begin
      return BIAS_ACC_W'(-(1 << (BIAS_ACC_W - 1)));
    end
    return BIAS_ACC_W'(sum);
  endfunction

endpackage
