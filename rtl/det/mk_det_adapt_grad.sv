// Detector adaptation gradients

module mk_det_adapt_grad
  import mk_pkg::*;
  import mk_det_pkg::*;
  import mk_det_adapt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Detector output beat with its samples
    input logic                                  i_event,
    input logic                                  i_start,
    input logic                                  i_stop,
    input logic        [   LANES-1:0][LLR_W-1:0] i_llr,
    input logic        [   LANES-1:0][ EQ_W-1:0] i_y,
    input logic        [   LANES-1:0]            i_erase,
    input logic        [TARGET_W-1:0]            i_g1,
    input logic        [TARGET_W-1:0]            i_g2,
    input adapt_cond_t [   CONDS-1:0]            i_cond,
    input logic        [         3:0]            i_shift_pred,
    input logic        [         3:0]            i_shift_bias,
    input logic        [         3:0]            i_shift_power,

    // Rounded gradient sums of the beat seven events back
    output logic                                            o_valid,
    output logic signed [CONDS-1:0][  TAPS-1:0][DSUM_W-1:0] o_pred,
    output logic signed [CONDS-1:0][ESUM_W-1:0]             o_bias,
    output logic signed [CONDS-1:0][PSUM_W-1:0]             o_power
);

  localparam int NOISE_W = LEVEL_W;
  localparam int BIAS_NOISE_W = LEVEL_W + 1;
  localparam int COND_W = 5;
  localparam int HALF = LANES / 2;

  // Stage 1: decisions, samples and eligibility
  logic s1_valid_r;
  logic [LANES+3:0] s1_bits_r;
  logic [LANES+2:0][EQ_W-1:0] s1_y_r;
  logic [LANES+2:0] s1_use_r;
  logic [LANES-1:0] s1_eligible_r;
  logic [3:0] history_bits_r;
  logic [2:0][EQ_W-1:0] history_y_r;
  logic [2:0] history_use_r;
  logic sector_r;

  // Stage 2: condition and noise samples
  logic s2_valid_r;
  logic [LANES-1:0][COND_W-1:0] s2_cond_r;
  logic signed [NOISE_W-1:0] s2_noise0_r[LANES];
  logic signed [NOISE_W-1:0] s2_noise_r[LANES][TAPS];
  logic [LANES-1:0] s2_eligible_r;

  // Stage 3: predictor products
  logic s3_valid_r;
  logic [LANES-1:0][COND_W-1:0] s3_cond_r;
  logic signed [BIAS_NOISE_W-1:0] s3_noise0_r[LANES];
  logic signed [NOISE_W-1:0] s3_noise_r[LANES][TAPS];
  logic signed [PRODUCT_W-1:0] s3_product_r[LANES][TAPS];
  logic [LANES-1:0] s3_eligible_r;
  logic [LANES-1:0][POWER_W-1:0] s3_power_r;

  // Stage 4: prediction error
  logic s4_valid_r;
  logic [LANES-1:0][COND_W-1:0] s4_cond_r;
  logic signed [ERROR_W-1:0] s4_error_r[LANES];
  logic signed [NOISE_W-1:0] s4_noise_r[LANES][TAPS];
  logic [LANES-1:0] s4_eligible_r;
  logic [LANES-1:0][POWER_W-1:0] s4_power_r;

  // Stage 5: gradient products, zero for bits that do not adapt
  logic s5_valid_r;
  logic [LANES-1:0][COND_W-1:0] s5_cond_r;
  logic signed [GRAD_W-1:0] s5_grad_r[LANES][TAPS];
  logic signed [ERROR_W-1:0] s5_error_r[LANES];
  logic signed [POWER_GRAD_W-1:0] s5_power_r[LANES];

  // Stages 6 and 7: sums per condition
  logic s6_valid_r;
  logic signed [DSUM_W-1:0] s6_pred_r[CONDS][TAPS][2];
  logic signed [ESUM_W-1:0] s6_bias_r[CONDS][2];
  logic signed [PSUM_W-1:0] s6_power_r[CONDS][2];
  logic s7_valid_r;
  logic signed [CONDS-1:0][TAPS-1:0][DSUM_W-1:0] s7_pred_r;
  logic signed [CONDS-1:0][ESUM_W-1:0] s7_bias_r;
  logic signed [CONDS-1:0][PSUM_W-1:0] s7_power_r;

  // Symbol of a decided bit times a tap
  function automatic logic signed [NOISE_W-1:0] times_symbol(logic bit_value,
                                                             logic signed [NOISE_W-1:0] tap);
    return bit_value ? tap : -tap;
  endfunction

  // Squared error less the power estimate in use
  function automatic logic signed [POWER_GRAD_W-1:0] power_error(logic signed [ERROR_W-1:0] error,
                                                                 logic [POWER_W-1:0] estimate);
    logic [SQUARE_W-1:0] square;
    square = SQUARE_W'(error * error);
    return $signed({2'b00, square}) - $signed(POWER_GRAD_W'(estimate));
  endfunction

  // Stage 1, decide 1 on a negative LLR and clear the history at a start beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sector_r <= 1'b0;
      history_use_r <= '0;
      history_bits_r <= '0;
    end else if (i_event) begin
      if (i_start) begin
        sector_r <= 1'b1;
      end else if (i_stop) begin
        sector_r <= 1'b0;
      end
      for (int l = 0; l < 4; l++) begin
        history_bits_r[l] <= i_llr[LANES-4+l][LLR_W-1];
      end
      for (int j = 0; j < 3; j++) begin
        history_use_r[j] <= !i_erase[LANES-3+j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_event) begin
      history_y_r <= i_y[LANES-1:LANES-3];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_event) begin
      for (int l = 0; l < LANES; l++) begin
        s1_bits_r[l+4] <= i_llr[l][LLR_W-1];
        s1_y_r[l+3] <= i_y[l];
        s1_use_r[l+3] <= !i_erase[l];
        s1_eligible_r[l] <= (i_start || (sector_r && !i_stop)) && !i_erase[l]
            && !(i_start && (l < 4));
      end
      s1_bits_r[3:0] <= i_start ? 4'd0 : history_bits_r;
      s1_y_r[2:0] <= history_y_r;
      s1_use_r[2:0] <= i_start ? 3'd0 : history_use_r;
    end
  end

  // Stage 2, noise samples of the decided branch, without the bias
  always_ff @(posedge i_clk) begin
    if (i_event) begin
      for (int l = 0; l < LANES; l++) begin
        // Bit 4 holds b(k) and bit 0 b(k-4), while the condition index has b(k) at bit 0
        logic [4:0] bits;
        logic signed [NOISE_W-1:0] four_y;
        logic signed [NOISE_W-1:0] level;
        bits = s1_bits_r[l+4-:5];
        s2_cond_r[l] <= {bits[0], bits[1], bits[2], bits[3], bits[4]};
        four_y = NOISE_W'($signed(s1_y_r[l+3])) <<< 2;
        level = times_symbol(bits[4], NOISE_W'(64)) + times_symbol(
            bits[3], NOISE_W'($signed(i_g1))) + times_symbol(bits[2], NOISE_W'($signed(i_g2)));
        s2_noise0_r[l] <= four_y - level;
        for (int j = 1; j <= TAPS; j++) begin
          four_y = NOISE_W'($signed(s1_y_r[l+3-j])) <<< 2;
          level = times_symbol(bits[4-j], NOISE_W'(64)) +
              times_symbol(bits[3-j], NOISE_W'($signed(i_g1)));
          if (j < TAPS) begin
            level = level + times_symbol(bits[2-j], NOISE_W'($signed(i_g2)));
          end
          s2_noise_r[l][j-1] <= s1_use_r[l+3-j] ? four_y - level : '0;
        end
      end
      s2_eligible_r <= s1_eligible_r;
    end
  end

  // Stage 3, select the condition's fields, multiply and remove the bias
  always_ff @(posedge i_clk) begin
    if (i_event) begin
      for (int l = 0; l < LANES; l++) begin
        adapt_cond_t cond;
        cond = i_cond[s2_cond_r[l]];
        s3_noise0_r[l] <= BIAS_NOISE_W'(s2_noise0_r[l]) - (BIAS_NOISE_W'($signed(cond.bias)) <<< 2);
        for (int j = 0; j < TAPS; j++) begin
          s3_product_r[l][j] <= PRODUCT_W'($signed(cond.p[j])) * PRODUCT_W'(s2_noise_r[l][j]);
          s3_noise_r[l][j]   <= s2_noise_r[l][j];
        end
        s3_power_r[l] <= cond.power;
      end
      s3_cond_r <= s2_cond_r;
      s3_eligible_r <= s2_eligible_r;
    end
  end

  // Stage 4, prediction and clamped error
  always_ff @(posedge i_clk) begin
    if (i_event) begin
      for (int l = 0; l < LANES; l++) begin
        logic signed [PREDICT_W-1:0] sum;
        logic signed [PREDICT_W-1:0] error;
        sum = PREDICT_W'(s3_product_r[l][0]) + PREDICT_W'(s3_product_r[l][1])
            + PREDICT_W'(s3_product_r[l][2]) + PREDICT_W'(32);
        error = PREDICT_W'(s3_noise0_r[l]) - (sum >>> 6);
        if (error > PREDICT_W'(ERROR_MAX)) begin
          s4_error_r[l] <= ERROR_W'(ERROR_MAX);
        end else if (error < -PREDICT_W'(ERROR_MAX)) begin
          s4_error_r[l] <= -ERROR_W'(ERROR_MAX);
        end else begin
          s4_error_r[l] <= ERROR_W'(error);
        end
        s4_noise_r[l] <= s3_noise_r[l];
      end
      s4_power_r <= s3_power_r;
      s4_cond_r <= s3_cond_r;
      s4_eligible_r <= s3_eligible_r;
    end
  end

  // Stage 5, gradient products of the bits that adapt
  always_ff @(posedge i_clk) begin
    if (i_event) begin
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < TAPS; j++) begin
          s5_grad_r[l][j] <= s4_eligible_r[l] ?
              GRAD_W'(s4_error_r[l]) * GRAD_W'(s4_noise_r[l][j]) : '0;
        end
        s5_error_r[l] <= s4_eligible_r[l] ? s4_error_r[l] : '0;
        s5_power_r[l] <= s4_eligible_r[l] ? POWER_GRAD_W'(power_error(
            s4_error_r[l], s4_power_r[l]
        )) : '0;
      end
      s5_cond_r <= s4_cond_r;
    end
  end

  // Stage 6, sum lanes 0 to 3 and 4 to 7 of every condition
  always_ff @(posedge i_clk) begin
    if (i_event) begin
      for (int c = 0; c < CONDS; c++) begin
        for (int h = 0; h < 2; h++) begin
          logic signed [ESUM_W-1:0] bias_sum;
          logic signed [PSUM_W-1:0] power_sum;
          bias_sum = '0;
          for (int l = HALF * h; l < HALF * (h + 1); l++) begin
            if (s5_cond_r[l] == COND_W'(c)) begin
              bias_sum = bias_sum + ESUM_W'(s5_error_r[l]);
            end
          end
          s6_bias_r[c][h] <= bias_sum;
          power_sum = '0;
          for (int l = HALF * h; l < HALF * (h + 1); l++) begin
            if (s5_cond_r[l] == COND_W'(c)) begin
              power_sum = power_sum + PSUM_W'(s5_power_r[l]);
            end
          end
          s6_power_r[c][h] <= power_sum;
          for (int j = 0; j < TAPS; j++) begin
            logic signed [DSUM_W-1:0] pred_sum;
            pred_sum = '0;
            for (int l = HALF * h; l < HALF * (h + 1); l++) begin
              if (s5_cond_r[l] == COND_W'(c)) begin
                pred_sum = pred_sum + DSUM_W'(s5_grad_r[l][j]);
              end
            end
            s6_pred_r[c][j][h] <= pred_sum;
          end
        end
      end
    end
  end

  // Stage 7, full sums with the rounding constants
  always_ff @(posedge i_clk) begin
    if (i_event) begin
      for (int c = 0; c < CONDS; c++) begin
        for (int j = 0; j < TAPS; j++) begin
          s7_pred_r[c][j] <= s6_pred_r[c][j][0] + s6_pred_r[c][j][1] +
              DSUM_W'(round_half(i_shift_pred));
        end
        s7_bias_r[c]  <= s6_bias_r[c][0] + s6_bias_r[c][1] + ESUM_W'(round_half(i_shift_bias));
        s7_power_r[c] <= s6_power_r[c][0] + s6_power_r[c][1] + PSUM_W'(round_half(i_shift_power));
      end
    end
  end

  // Carry the beat valid flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      s5_valid_r <= 1'b0;
      s6_valid_r <= 1'b0;
      s7_valid_r <= 1'b0;
    end else if (i_event) begin
      s1_valid_r <= 1'b1;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      s5_valid_r <= s4_valid_r;
      s6_valid_r <= s5_valid_r;
      s7_valid_r <= s6_valid_r;
    end
  end

  assign o_valid = s7_valid_r;
  assign o_pred  = s7_pred_r;
  assign o_bias  = s7_bias_r;
  assign o_power = s7_power_r;

endmodule
