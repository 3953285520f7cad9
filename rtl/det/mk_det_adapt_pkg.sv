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

  // Power estimates: value in use, working value, per-lane and per-condition gradients
  localparam int POWER_W = 16;
  localparam int POWER_ACC_W = POWER_W + ADAPT_FRAC;
  localparam int POWER_GRAD_W = SQUARE_W + 2;
  localparam int PSUM_W = 24;

  // Weight and offset maps
  localparam int EXP_W = 4;
  localparam int MANT_W = 4;
  localparam int RECIP_W = 14;
  localparam int LOG_W = 8;

  // Predictor taps, bias and power estimate of one condition as the gradient stages use them
  typedef struct packed {
    logic [POWER_W-1:0]         power;
    logic [BIAS_W-1:0]          bias;
    logic [TAPS-1:0][TAP_W-1:0] p;
  } adapt_cond_t;

  // Row 23 fields
  typedef struct packed {
    logic       weight_adapt;
    logic [3:0] mu_weight;
    logic       freeze_bias;
    logic       freeze_pred;
    logic [3:0] mu_bias;
    logic [3:0] mu_pred;
  } adapt_ctrl_t;

  // Reciprocal table, round(2^19 / (33 + 2F))
  function automatic logic [RECIP_W-1:0] recip_table(input logic [MANT_W-1:0] mant);
    case (mant)
      4'd0: return 14'd15888;
      4'd1: return 14'd14980;
      4'd2: return 14'd14170;
      4'd3: return 14'd13443;
      4'd4: return 14'd12788;
      4'd5: return 14'd12193;
      4'd6: return 14'd11651;
      4'd7: return 14'd11155;
      4'd8: return 14'd10700;
      4'd9: return 14'd10280;
      4'd10: return 14'd9892;
      4'd11: return 14'd9533;
      4'd12: return 14'd9198;
      4'd13: return 14'd8886;
      4'd14: return 14'd8595;
      default: return 14'd8322;
    endcase
  endfunction

  // Logarithm tables, round(16 ln((33 + 2F) / 32)) and round(16 ln 2 E)
  function automatic logic [LOG_W-1:0] log_table(input logic [EXP_W-1:0] exponent,
                                                 input logic [MANT_W-1:0] mant);
    logic [LOG_W-1:0] whole;
    logic [LOG_W-1:0] part;
    case (exponent)
      4'd0: whole = 8'd0;
      4'd1: whole = 8'd11;
      4'd2: whole = 8'd22;
      4'd3: whole = 8'd33;
      4'd4: whole = 8'd44;
      4'd5: whole = 8'd55;
      4'd6: whole = 8'd67;
      4'd7: whole = 8'd78;
      4'd8: whole = 8'd89;
      4'd9: whole = 8'd100;
      4'd10: whole = 8'd111;
      4'd11: whole = 8'd122;
      4'd12: whole = 8'd133;
      4'd13: whole = 8'd144;
      4'd14: whole = 8'd155;
      default: whole = 8'd166;
    endcase
    case (mant)
      4'd0: part = 8'd0;
      4'd1: part = 8'd1;
      4'd2: part = 8'd2;
      4'd3: part = 8'd3;
      4'd4: part = 8'd4;
      4'd5, 4'd6: part = 8'd5;
      4'd7: part = 8'd6;
      4'd8, 4'd9: part = 8'd7;
      4'd10: part = 8'd8;
      4'd11, 4'd12: part = 8'd9;
      4'd13, 4'd14: part = 8'd10;
      default: part = 8'd11;
    endcase
    return whole + part;
  endfunction

  // Leading-one position of max(value, 1) and the four bits below it
  function automatic logic [EXP_W+MANT_W-1:0] split_value(input logic [POWER_W-1:0] value);
    logic [ EXP_W-1:0] exponent;
    logic [MANT_W-1:0] mant;
    exponent = '0;
    for (int b = 1; b < POWER_W; b++) begin
      if (value[b]) exponent = EXP_W'(b);
    end
    mant = MANT_W'({value, MANT_W'(0)} >> exponent);
    return {exponent, mant};
  endfunction

  // Rounded right shift of a table value
  function automatic logic [RECIP_W-1:0] recip_shift(input logic [RECIP_W-1:0] value,
                                                     input logic [EXP_W-1:0] exponent);
    logic [RECIP_W:0] half;
    half = (exponent == '0) ? '0 : (RECIP_W + 1)'(1) << (exponent - 1'b1);
    return RECIP_W'(((RECIP_W + 1)'(value) + half) >> exponent);
  endfunction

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

  function automatic logic [POWER_ACC_W-1:0] power_step(input logic [POWER_ACC_W-1:0] acc,
                                                        input logic signed [PSUM_W-1:0] step,
                                                        input logic [3:0] shift);
    logic signed [POWER_ACC_W+1:0] sum;
    sum = $signed({2'b00, acc}) + (POWER_ACC_W + 2)'(step >>> shift);
    if (sum < 0) begin
      return '0;
    end else if (sum > (POWER_ACC_W + 2)'((1 << POWER_ACC_W) - 1)) begin
      return '1;
    end
    return POWER_ACC_W'(sum);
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
