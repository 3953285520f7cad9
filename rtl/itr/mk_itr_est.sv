// Preamble phase and frequency estimator

module mk_itr_est
  import mk_pkg::*;
  import mk_itr_pkg::*;
  import mk_itr_coef_pkg::*;
#(
    parameter int READERS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Raw words of both readers from the gate's first sample
    input logic                                                      i_start,
    input logic        [               1:0][LANES-1:0][SAMPLE_W-1:0] i_data,
    input logic        [               1:0][LANES-1:0]               i_erase,
    input logic        [       RATIO_W-1:0]                          i_ratio,
    input logic        [    PRE_FREQ_W-1:0]                          i_pre_freq,
    input logic signed [READER_DELAY_W-1:0]                          i_delay,
    input logic                                                      i_both,

    // NCO gate state and bit count for the step
    input logic             i_nco_ready,
    input logic [BIT_W-1:0] i_bit,

    // Combined correction
    output logic                     o_freq_valid,
    output logic signed [FREQ_W-1:0] o_freq,
    output logic                     o_step_valid,
    output logic        [  MU_W-1:0] o_step
);

  localparam int N_W = 8;
  localparam int XW_W = SAMPLE_W + 1;
  localparam int PROD_W = XW_W + 8;
  localparam int LANE_SUM_W = PROD_W + 4;
  localparam int CORDIC_W = ACC_W + 2;
  localparam int CORDIC_STAGES = 8;
  localparam int WINDOWS = 6;
  localparam int WINDOW_ID_W = 3;
  localparam int ERASE_LIMIT = 4;
  localparam int ERASE_LIMIT_BOTH = 8;
  localparam int DELAY_PRODUCT_W = FRAC_W + READER_DELAY_W + 1;
  localparam int ERASED_W = 6;
  localparam int SLOPE_W = ANGLE_W + 5;
  localparam int MEAN_W = ANGLE_W + 3;
  localparam int NUM_D_W = ANGLE_W + 8;
  localparam int NUM_E_W = ANGLE_W + 10;
  localparam int RECIP_W = 19;
  localparam int RECIP_SHIFT = 20;
  localparam int DIFF_W = ANGLE_W + 3;
  localparam int RATIO_HI_W = 16;
  localparam int STEP_FRAC_W = 22;
  localparam int CENTRE = 48;

  typedef enum logic [3:0] {
    EST_IDLE,
    EST_WAIT,
    EST_PRODUCT,
    EST_NUMER,
    EST_SCALE,
    EST_MID,
    EST_FREQ,
    EST_SNAP,
    EST_STEP,
    EST_DONE
  } est_state_e;

  // Gate state
  logic [RATIO_HI_W-1:0] ratio_r;
  logic [FRAC_W+1:0] freq_r;
  logic [N_W-1:0] limit_r[WINDOWS+1];
  logic [FRAC_W+1:0] delta_r;
  logic both_r;
  logic active_r;

  // Word stage
  logic [FRAC_W+1:0] theta_r;
  logic [N_W-1:0] base_r;
  logic [FRAC_W+1:0] theta_use;
  logic [N_W-1:0] base_use;
  logic [1:0][LANES-1:0][SAMPLE_W-1:0] e0_data_r;
  logic [1:0][LANES-1:0] e0_erase_r;
  logic [FRAC_W+1:0] e0_theta_r;
  logic [N_W-1:0] e0_base_r;
  logic e0_valid_r;

  // Lane stages, each word split between its first window and the next
  logic signed [SAMPLE_W-1:0] e1_x_r[2][LANES];
  logic signed [7:0] e1_cos_r[2][LANES];
  logic signed [7:0] e1_sin_r[2][LANES];
  logic [7:0] e1_hann_r[2][LANES];
  logic [1:0][LANES-1:0] e1_in_r;
  logic [1:0][LANES-1:0] e1_erased_r;
  logic [LANES-1:0] e1_next_r;
  logic [WINDOW_ID_W-1:0] e1_window_r;
  logic e1_end_r;
  logic signed [XW_W-1:0] e2_xw_r[2][LANES];
  logic signed [7:0] e2_cos_r[2][LANES];
  logic signed [7:0] e2_sin_r[2][LANES];
  logic [1:0][LANES-1:0] e2_erased_r;
  logic [LANES-1:0] e2_next_r;
  logic [WINDOW_ID_W-1:0] e2_window_r;
  logic e2_end_r;
  logic signed [PROD_W-1:0] e3_cos_r[2][LANES];
  logic signed [PROD_W-1:0] e3_sin_r[2][LANES];
  logic [1:0][LANES-1:0] e3_erased_r;
  logic [LANES-1:0] e3_next_r;
  logic [WINDOW_ID_W-1:0] e3_window_r;
  logic e3_end_r;
  logic signed [LANE_SUM_W-1:0] e4_cos_r[2];
  logic signed [LANE_SUM_W-1:0] e4_sin_r[2];
  logic [4:0] e4_erased_r[2];
  logic [WINDOW_ID_W-1:0] e4_window_r;
  logic e4_end_r;
  logic [4:1] live_r;

  // Accumulators, one pair per window, and the closing window
  logic signed [ACC_W-1:0] acc_cos_r[WINDOWS];
  logic signed [ACC_W-1:0] acc_sin_r[WINDOWS];
  logic [ERASED_W-1:0] erased_r[WINDOWS];
  logic go_r;
  logic [WINDOW_ID_W-1:0] go_id_r;

  // CORDIC pipeline
  logic signed [CORDIC_W-1:0] cx_r[CORDIC_STAGES+1];
  logic signed [CORDIC_W-1:0] cy_r[CORDIC_STAGES+1];
  logic [ANGLE_W-1:0] cz_r[CORDIC_STAGES+1];
  logic [CORDIC_STAGES:0] cgo_r;
  logic [WINDOW_ID_W-1:0] cid_r[CORDIC_STAGES+1];

  // Line fit and correction
  est_state_e state_r;
  logic [WINDOW_ID_W-1:0] expect_r;
  logic [ANGLE_W-1:0] reference_r;
  logic [WINDOWS-1:0] used_r;
  logic [2:0] count_r;
  logic signed [4:0] time_sum_r;
  logic [6:0] square_sum_r;
  logic signed [SLOPE_W-1:0] slope_r;
  logic signed [MEAN_W-1:0] mean_r;
  logic signed [NUM_D_W-1:0] count_slope_r;
  logic signed [NUM_D_W-1:0] time_mean_r;
  logic signed [NUM_E_W-1:0] square_mean_r;
  logic signed [NUM_E_W-1:0] time_slope_r;
  logic signed [NUM_D_W-1:0] num_diff_r;
  logic signed [NUM_E_W-1:0] num_error_r;
  logic [RECIP_W-1:0] recip_r;
  logic signed [NUM_D_W+RECIP_W:0] diff_scaled_r;
  logic signed [NUM_E_W+RECIP_W:0] error_scaled_r;
  logic signed [DIFF_W-1:0] diff_r;
  logic signed [15:0] error_mid_r;
  logic [1:0] wait_r;
  logic signed [BIT_W:0] elapsed_r;
  logic signed [STEP_FRAC_W+DIFF_W-1:0] drift_r;
  logic [STEP_FRAC_W-1:0] frac_r;
  logic freq_valid_r;
  logic signed [FREQ_W-1:0] freq_out_r;
  logic step_valid_r;
  logic [MU_W-1:0] step_r;

  // Load the gate's window limits and reference step
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      logic [RATIO_W+6:0] span16;
      logic [RATIO_W+6:0] span32;
      logic [RATIO_W+6:0] span64;
      logic [RATIO_W+6:0] span[WINDOWS+1];
      span16  = (RATIO_W + 7)'(i_ratio) << 4;
      span32  = (RATIO_W + 7)'(i_ratio) << 5;
      span64  = (RATIO_W + 7)'(i_ratio) << 6;
      span[0] = '0;
      span[1] = span16;
      span[2] = span32;
      span[3] = span32 + span16;
      span[4] = span64;
      span[5] = span64 + span16;
      span[6] = span64 + span32;
      for (int k = 0; k <= WINDOWS; k++) begin
        limit_r[k] <= N_W'((span[k] + (RATIO_W + 7)'((1 << FRAC_W) - 1)) >> FRAC_W);
      end
      ratio_r <= i_ratio[RATIO_W-1-:RATIO_HI_W];
      freq_r  <= (FRAC_W + 2)'(i_pre_freq >> 2);
    end
  end

  // Take reader 1's delay in reference phase units for the gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      both_r <= 1'b0;
    end else if (i_start) begin
      both_r <= i_both && (READERS > 1);
    end
    if (i_start) begin
      logic signed [DELAY_PRODUCT_W-1:0] product;
      product = DELAY_PRODUCT_W'(i_delay) * $signed({1'b0, FRAC_W'(i_pre_freq >> 2)});
      delta_r <= (FRAC_W + 2)'(product >>> READER_DELAY_FRAC_W);
    end
  end

  // Advance the reference phase by eight samples a word
  assign theta_use = i_start ? '0 : theta_r;
  assign base_use  = i_start ? '0 : base_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      theta_r <= '0;
      base_r <= '0;
      active_r <= 1'b0;
      e0_valid_r <= 1'b0;
    end else begin
      theta_r <= theta_use + (FRAC_W + 2)'((i_start ? (FRAC_W + 2)'(i_pre_freq >> 2) : freq_r) << 3);
      base_r <= (base_use > N_W'(255 - LANES)) ? base_use : base_use + N_W'(LANES);
      if (i_start) begin
        active_r <= 1'b1;
      end else if (base_r > limit_r[WINDOWS]) begin
        active_r <= 1'b0;
      end
      e0_valid_r <= i_start | active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e0_data_r  <= i_data;
    e0_erase_r <= i_erase;
    if (READERS == 1) begin
      e0_data_r[1]  <= '0;
      e0_erase_r[1] <= '0;
    end
    e0_theta_r <= theta_use;
    e0_base_r  <= base_use;
  end

  // Find each lane's window and look up its reference
  // An erased sample is left out of its window, so an asperity at the gate
  // weakens the first window's phase instead of pulling it.
  always_ff @(posedge i_clk) begin
    logic [WINDOW_ID_W-1:0] first_window;
    logic [WINDOW_ID_W-1:0] past_window;
    logic [N_W:0] past;
    first_window = '0;
    past_window = '0;
    past = (N_W + 1)'(e0_base_r) + (N_W + 1)'(LANES);
    for (int k = 1; k <= WINDOWS; k++) begin
      if ((N_W + 1)'(e0_base_r) >= (N_W + 1)'(limit_r[k])) first_window = WINDOW_ID_W'(k);
      if (past >= (N_W + 1)'(limit_r[k])) past_window = WINDOW_ID_W'(k);
    end
    for (int l = 0; l < LANES; l++) begin
      logic [FRAC_W+1:0] theta[2];
      logic [N_W:0] n;
      logic [WINDOW_ID_W-1:0] lane_window;
      logic in_window;
      theta[0] = e0_theta_r + (FRAC_W + 2)'(freq_r * l);
      theta[1] = theta[0] - delta_r;
      n = (N_W + 1)'(e0_base_r) + (N_W + 1)'(l);
      lane_window = '0;
      for (int k = 1; k <= WINDOWS; k++) begin
        if (n >= (N_W + 1)'(limit_r[k])) lane_window = WINDOW_ID_W'(k);
      end
      in_window = e0_valid_r && lane_window < WINDOW_ID_W'(WINDOWS);
      for (int r = 0; r < 2; r++) begin
        logic [5:0] sine_index;
        logic [5:0] hann_index;
        logic used;
        sine_index = 6'((theta[r] + (FRAC_W + 2)'(1 << (FRAC_W - 7))) >> (FRAC_W - 6));
        hann_index = 6'((theta[r] + (FRAC_W + 2)'(1 << (FRAC_W - 5))) >> (FRAC_W - 4));
        used = in_window && (r == 0 || both_r);
        e1_x_r[r][l] <= $signed(e0_data_r[r][l]);
        e1_sin_r[r][l] <= SINE_TABLE[sine_index];
        e1_cos_r[r][l] <= SINE_TABLE[6'(sine_index+6'd16)];
        e1_hann_r[r][l] <= HANN_TABLE[hann_index];
        e1_in_r[r][l] <= used && !e0_erase_r[r][l];
        e1_erased_r[r][l] <= used && e0_erase_r[r][l];
      end
      e1_next_r[l] <= lane_window != first_window;
    end

    // Mark the word that holds the first window's last sample
    e1_window_r <= first_window;
    e1_end_r <= e0_valid_r && first_window < WINDOW_ID_W'(WINDOWS) && past_window != first_window;
  end

  // Apply the Hann window
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < 2; r++) begin
      for (int l = 0; l < LANES; l++) begin
        logic signed [SAMPLE_W+9:0] weighted;
        weighted = (SAMPLE_W + 10)'(e1_x_r[r][l]) * $signed({2'b00, e1_hann_r[r][l]});
        e2_xw_r[r][l]  <= e1_in_r[r][l] ? XW_W'((weighted + (SAMPLE_W + 10)'(128)) >>> 8) : '0;
        e2_cos_r[r][l] <= e1_cos_r[r][l];
        e2_sin_r[r][l] <= e1_sin_r[r][l];
      end
    end
    e2_erased_r <= e1_erased_r;
    e2_next_r <= e1_next_r;
    e2_window_r <= e1_window_r;
    e2_end_r <= e1_end_r;
  end

  // Multiply by the reference
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < 2; r++) begin
      for (int l = 0; l < LANES; l++) begin
        e3_cos_r[r][l] <= PROD_W'(e2_xw_r[r][l]) * PROD_W'(e2_cos_r[r][l]);
        e3_sin_r[r][l] <= PROD_W'(e2_xw_r[r][l]) * PROD_W'(e2_sin_r[r][l]);
      end
    end
    e3_erased_r <= e2_erased_r;
    e3_next_r <= e2_next_r;
    e3_window_r <= e2_window_r;
    e3_end_r <= e2_end_r;
  end

  // Sum the lanes of both readers for each window
  always_ff @(posedge i_clk) begin
    for (int part = 0; part < 2; part++) begin
      logic signed [LANE_SUM_W-1:0] pair_cos[LANES];
      logic signed [LANE_SUM_W-1:0] pair_sin[LANES];
      logic signed [PROD_W-1:0] cos_part[2*LANES];
      logic signed [PROD_W-1:0] sin_part[2*LANES];
      logic [LANES-1:0] mask;
      mask = part[0] ? e3_next_r : ~e3_next_r;
      for (int r = 0; r < 2; r++) begin
        for (int l = 0; l < LANES; l++) begin
          cos_part[r*LANES+l] = mask[l] ? e3_cos_r[r][l] : '0;
          sin_part[r*LANES+l] = mask[l] ? e3_sin_r[r][l] : '0;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        pair_cos[l] = LANE_SUM_W'(cos_part[2*l]) + LANE_SUM_W'(cos_part[2*l+1]);
        pair_sin[l] = LANE_SUM_W'(sin_part[2*l]) + LANE_SUM_W'(sin_part[2*l+1]);
      end
      e4_cos_r[part] <= ((pair_cos[0] + pair_cos[1]) + (pair_cos[2] + pair_cos[3])) +
          ((pair_cos[4] + pair_cos[5]) + (pair_cos[6] + pair_cos[7]));
      e4_sin_r[part] <= ((pair_sin[0] + pair_sin[1]) + (pair_sin[2] + pair_sin[3])) +
          ((pair_sin[4] + pair_sin[5]) + (pair_sin[6] + pair_sin[7]));
      e4_erased_r[part] <= 5'($countones(
          e3_erased_r[0] & mask
      )) + 5'($countones(
          e3_erased_r[1] & mask
      ));
    end
    e4_window_r <= e3_window_r;
    e4_end_r <= e3_end_r;
  end

  // Follow the valid words down the lane stages
  // The stages themselves are not reset, so a one-cycle reset would let
  // words from before it reach the accumulators and the window triggers.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[3:1], e0_valid_r};
    end
  end

  // Accumulate each window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int w = 0; w < WINDOWS; w++) begin
        acc_cos_r[w] <= '0;
        acc_sin_r[w] <= '0;
        erased_r[w]  <= '0;
      end
      go_r <= 1'b0;
      go_id_r <= '0;
    end else if (live_r[4]) begin
      for (int w = 0; w < WINDOWS; w++) begin
        if (WINDOW_ID_W'(w) == e4_window_r) begin
          acc_cos_r[w] <= acc_cos_r[w] + ACC_W'(e4_cos_r[0]);
          acc_sin_r[w] <= acc_sin_r[w] + ACC_W'(e4_sin_r[0]);
          erased_r[w]  <= erased_r[w] + ERASED_W'(e4_erased_r[0]);
        end else if (WINDOW_ID_W'(w) == e4_window_r + 1'b1) begin
          acc_cos_r[w] <= acc_cos_r[w] + ACC_W'(e4_cos_r[1]);
          acc_sin_r[w] <= acc_sin_r[w] + ACC_W'(e4_sin_r[1]);
          erased_r[w]  <= erased_r[w] + ERASED_W'(e4_erased_r[1]);
        end
      end
      go_r <= e4_end_r;
      go_id_r <= e4_window_r;
    end else begin
      go_r <= 1'b0;
    end
  end

  // Fold into the right half plane
  always_ff @(posedge i_clk) begin
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    x = CORDIC_W'(acc_cos_r[go_id_r]);
    y = CORDIC_W'(acc_sin_r[go_id_r]);
    if (x < 0) begin
      cx_r[0] <= -x;
      cy_r[0] <= -y;
      cz_r[0] <= ANGLE_W'(1 << (ANGLE_W - 1));
    end else begin
      cx_r[0] <= x;
      cy_r[0] <= y;
      cz_r[0] <= '0;
    end
    cid_r[0] <= go_id_r;
    for (int s = 1; s <= CORDIC_STAGES; s++) begin
      cid_r[s] <= cid_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      cgo_r <= '0;
    end else begin
      cgo_r <= {cgo_r[CORDIC_STAGES-1:0], go_r};
    end
  end

  // Rotate toward the axis, two iterations a stage
  for (genvar s = 0; s < CORDIC_STAGES; s++) begin : g_cordic
    always_ff @(posedge i_clk) begin
      logic signed [CORDIC_W-1:0] x;
      logic signed [CORDIC_W-1:0] y;
      logic [ANGLE_W-1:0] z;
      x = cx_r[s];
      y = cy_r[s];
      z = cz_r[s];
      for (int i = 2 * s; i < 2 * s + 2; i++) begin
        logic signed [CORDIC_W-1:0] x_shift;
        logic signed [CORDIC_W-1:0] y_shift;
        x_shift = x >>> i;
        y_shift = y >>> i;
        if (y >= 0) begin
          x = x + y_shift;
          y = y - x_shift;
          z = z + ATAN_TABLE[i];
        end else begin
          x = x - y_shift;
          y = y + x_shift;
          z = z - ATAN_TABLE[i];
        end
      end
      cx_r[s+1] <= x;
      cy_r[s+1] <= y;
      cz_r[s+1] <= z;
    end
  end

  // Sequence the combined correction
  // The frequency waits until the NCO has restarted on the gate, because at
  // low ratios the estimate is ready before the delayed window reaches it.
  // The NCO lays its first instants on the new period two cycles after the
  // frequency is issued, so the bit count is sampled then and the step lands
  // six cycles after the frequency.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      state_r <= i_start ? EST_WAIT : EST_IDLE;
      expect_r <= '0;
      used_r <= '0;
      count_r <= '0;
      time_sum_r <= '0;
      square_sum_r <= '0;
      mean_r <= '0;
      slope_r <= '0;
      freq_valid_r <= 1'b0;
      step_valid_r <= 1'b0;
      wait_r <= '0;
    end else begin
      freq_valid_r <= 1'b0;
      step_valid_r <= 1'b0;
      case (state_r)
        // Add each window to the line fit as its angle arrives
        // A window with more than ERASE_LIMIT erased samples is left out, and
        // the others are unwrapped against the first window used.
        EST_WAIT: begin
          if (cgo_r[CORDIC_STAGES]) begin
            logic used;
            logic [ANGLE_W-1:0] reference;
            logic signed [ANGLE_W-1:0] relative;
            logic signed [4:0] time_index;
            used = erased_r[expect_r] <= ERASED_W'(both_r ? ERASE_LIMIT_BOTH : ERASE_LIMIT);
            reference = (count_r == '0) ? cz_r[CORDIC_STAGES] : reference_r;
            relative = $signed(cz_r[CORDIC_STAGES] - reference);
            time_index = 5'(2 * expect_r) - 5'sd5;
            if (used) begin
              reference_r <= reference;
              used_r[expect_r] <= 1'b1;
              count_r <= count_r + 3'd1;
              time_sum_r <= time_sum_r + time_index;
              square_sum_r <= square_sum_r + 7'(time_index * time_index);
              mean_r <= mean_r + MEAN_W'(relative);
              slope_r <= slope_r + SLOPE_W'(relative) * SLOPE_W'(time_index);
            end
            expect_r <= expect_r + 1'b1;
            if (expect_r == WINDOW_ID_W'(WINDOWS - 1)) begin
              state_r <= EST_PRODUCT;
            end
          end
        end

        // Form the numerators of the slope and of the phase at t = 0
        EST_PRODUCT: begin
          count_slope_r <= NUM_D_W'(slope_r) * NUM_D_W'($signed({1'b0, count_r}));
          time_mean_r <= NUM_D_W'(mean_r) * NUM_D_W'(time_sum_r);
          square_mean_r <= NUM_E_W'(mean_r) * NUM_E_W'($signed({1'b0, square_sum_r}));
          time_slope_r <= NUM_E_W'(slope_r) * NUM_E_W'(time_sum_r);
          state_r <= EST_NUMER;
        end
        EST_NUMER: begin
          num_diff_r <= count_slope_r - time_mean_r;
          num_error_r <= square_mean_r - time_slope_r;
          recip_r <= FIT_RECIP_TABLE[used_r];
          state_r <= EST_SCALE;
        end
        EST_SCALE: begin
          diff_scaled_r <= (NUM_D_W + RECIP_W + 1)'(num_diff_r) * $signed({1'b0, recip_r});
          error_scaled_r <= (NUM_E_W + RECIP_W + 1)'(num_error_r) * $signed({1'b0, recip_r});
          state_r <= EST_MID;
        end

        // Round to the frequency error and the phase error at bit 48
        // With no window used the phase is taken as zero, so the step is zero.
        EST_MID: begin
          diff_r <= DIFF_W'((diff_scaled_r + (NUM_D_W + RECIP_W + 1)'(1 << (RECIP_SHIFT - 4))) >>>
                            (RECIP_SHIFT - 3));
          if (count_r == '0) begin
            error_mid_r <= '0;
          end else begin
            error_mid_r <= 16'(reference_r + ANGLE_W'(1 << (ANGLE_W - 3)) +
                               ANGLE_W'((error_scaled_r +
                                         (NUM_E_W + RECIP_W + 1)'(1 << (RECIP_SHIFT - 1))) >>>
                                        RECIP_SHIFT));
          end
          state_r <= EST_FREQ;
        end
        EST_FREQ: begin
          logic signed [RATIO_HI_W+DIFF_W:0] product;
          product = $signed({1'b0, ratio_r}) * diff_r;
          freq_out_r <= FREQ_W'((product + (RATIO_HI_W + DIFF_W + 1)'(1 << 13)) >>> 14);
          if (i_nco_ready) begin
            freq_valid_r <= 1'b1;
            wait_r <= 2'd0;
            state_r <= EST_SNAP;
          end
        end
        EST_SNAP: begin
          wait_r <= wait_r + 2'd1;
          if (wait_r == 2'd2) begin
            elapsed_r <= $signed({1'b0, i_bit}) - (BIT_W + 1)'(CENTRE);
            state_r   <= EST_STEP;
          end
        end
        EST_STEP: begin
          wait_r <= wait_r + 2'd1;
          if (wait_r == 2'd3) begin
            drift_r <= (STEP_FRAC_W + DIFF_W)'(diff_r) * (STEP_FRAC_W + DIFF_W)'(elapsed_r);
          end else if (wait_r == 2'd0) begin
            frac_r <= STEP_FRAC_W'(((STEP_FRAC_W + DIFF_W)'(error_mid_r) <<< 6) + drift_r);
          end else begin
            logic [STEP_FRAC_W+RATIO_HI_W-1:0] step;
            step = {{RATIO_HI_W{1'b0}}, frac_r} * {{STEP_FRAC_W{1'b0}}, ratio_r};
            step_r <= MU_W'((step + (STEP_FRAC_W + RATIO_HI_W)'(1 << 13)) >> 14);
            step_valid_r <= 1'b1;
            state_r <= EST_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  assign o_freq_valid = freq_valid_r;
  assign o_freq = freq_out_r;
  assign o_step_valid = step_valid_r;
  assign o_step = step_r;

`ifndef SYNTHESIS
  // Expect the windows in order, one rotation at a time
  a_window_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == EST_WAIT && cgo_r[CORDIC_STAGES]) |-> cid_r[CORDIC_STAGES] == expect_r);

  // Close only the six windows
  a_window_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      go_r |-> go_id_r < WINDOW_ID_W'(WINDOWS));

  // Issue the step after the frequency
  a_step_after_freq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |-> $past(
      state_r
  ) == EST_STEP);
`endif

endmodule
