// Preamble phase and frequency estimator

module mk_itr_est
  import mk_pkg::*;
  import mk_itr_pkg::*;
  import mk_itr_coef_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Raw reader-0 words from the gate's first sample
    input logic                                i_start,
    input logic [     LANES-1:0][SAMPLE_W-1:0] i_data,
    input logic [   RATIO_W-1:0]               i_ratio,
    input logic [PRE_FREQ_W-1:0]               i_pre_freq,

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
  localparam int LANE_SUM_W = PROD_W + 3;
  localparam int CORDIC_W = ACC_W + 2;
  localparam int CORDIC_STAGES = 8;
  localparam int DIFF_W = ANGLE_W + 1;
  localparam int RATIO_HI_W = 16;
  localparam int STEP_FRAC_W = 22;
  localparam int CENTRE_B = 40;
  localparam logic [15:0] THIRD = 16'd21845;

  typedef enum logic [3:0] {
    EST_IDLE,
    EST_WAIT_A,
    EST_WAIT_B,
    EST_WAIT_C,
    EST_THIRD,
    EST_MID,
    EST_FREQ,
    EST_SNAP,
    EST_STEP,
    EST_DONE
  } est_state_e;

  // Gate state
  logic [RATIO_HI_W-1:0] ratio_r;
  logic [FRAC_W+1:0] freq_r;
  logic [N_W-1:0] limit_a_r;
  logic [N_W-1:0] limit_b0_r;
  logic [N_W-1:0] limit_b1_r;
  logic [N_W-1:0] limit_c0_r;
  logic [N_W-1:0] limit_c1_r;
  logic active_r;

  // Word stage
  logic [FRAC_W+1:0] theta_r;
  logic [N_W-1:0] base_r;
  logic [FRAC_W+1:0] theta_use;
  logic [N_W-1:0] base_use;
  logic [LANES-1:0][SAMPLE_W-1:0] e0_data_r;
  logic [FRAC_W+1:0] e0_theta_r;
  logic [N_W-1:0] e0_base_r;
  logic e0_valid_r;

  // Lane stages
  logic signed [SAMPLE_W-1:0] e1_x_r[LANES];
  logic signed [7:0] e1_cos_r[LANES];
  logic signed [7:0] e1_sin_r[LANES];
  logic [7:0] e1_hann_r[LANES];
  logic [LANES-1:0] e1_in_r;
  logic [1:0] e1_window_r;
  logic [2:0] e1_end_r;
  logic signed [XW_W-1:0] e2_xw_r[LANES];
  logic signed [7:0] e2_cos_r[LANES];
  logic signed [7:0] e2_sin_r[LANES];
  logic [1:0] e2_window_r;
  logic [2:0] e2_end_r;
  logic signed [PROD_W-1:0] e3_cos_r[LANES];
  logic signed [PROD_W-1:0] e3_sin_r[LANES];
  logic [1:0] e3_window_r;
  logic [2:0] e3_end_r;
  logic signed [LANE_SUM_W-1:0] e4_cos_r;
  logic signed [LANE_SUM_W-1:0] e4_sin_r;
  logic [1:0] e4_window_r;
  logic [2:0] e4_end_r;
  logic [4:1] live_r;

  // Accumulators and triggers, one pair per window
  logic signed [ACC_W-1:0] acc_cos_r[3];
  logic signed [ACC_W-1:0] acc_sin_r[3];
  logic [2:0] go_r;

  // CORDIC pipeline
  logic signed [CORDIC_W-1:0] cx_r[CORDIC_STAGES+1];
  logic signed [CORDIC_W-1:0] cy_r[CORDIC_STAGES+1];
  logic [ANGLE_W-1:0] cz_r[CORDIC_STAGES+1];
  logic [CORDIC_STAGES:0] cgo_r;
  logic [1:0] cid_r[CORDIC_STAGES+1];

  // Correction
  est_state_e state_r;
  logic [ANGLE_W-1:0] angle_a_r;
  logic [ANGLE_W-1:0] angle_b_r;
  logic signed [ANGLE_W-1:0] from_a_r;
  logic signed [ANGLE_W-1:0] from_c_r;
  logic signed [DIFF_W-1:0] diff_r;
  logic signed [15:0] error_mid_r;
  logic signed [DIFF_W+16:0] third_r;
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
      logic [RATIO_W+5:0] span16;
      logic [RATIO_W+5:0] span32;
      logic [RATIO_W+5:0] span48;
      logic [RATIO_W+6:0] span64;
      logic [RATIO_W+6:0] span80;
      span16 = (RATIO_W + 6)'(i_ratio) << 4;
      span32 = (RATIO_W + 6)'(i_ratio) << 5;
      span48 = span16 + span32;
      span64 = (RATIO_W + 7)'(i_ratio) << 6;
      span80 = span64 + (RATIO_W + 7)'(span16);
      limit_a_r <= N_W'((span16 + (RATIO_W + 6)'((1 << FRAC_W) - 1)) >> FRAC_W);
      limit_b0_r <= N_W'((span32 + (RATIO_W + 6)'((1 << FRAC_W) - 1)) >> FRAC_W);
      limit_b1_r <= N_W'((span48 + (RATIO_W + 6)'((1 << FRAC_W) - 1)) >> FRAC_W);
      limit_c0_r <= N_W'((span64 + (RATIO_W + 7)'((1 << FRAC_W) - 1)) >> FRAC_W);
      limit_c1_r <= N_W'((span80 + (RATIO_W + 7)'((1 << FRAC_W) - 1)) >> FRAC_W);
      ratio_r <= i_ratio[RATIO_W-1-:RATIO_HI_W];
      freq_r <= (FRAC_W + 2)'(i_pre_freq >> 2);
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
      end else if (base_r > limit_c1_r) begin
        active_r <= 1'b0;
      end
      e0_valid_r <= i_start | active_r;
    end
  end

  always_ff @(posedge i_clk) begin
    e0_data_r  <= i_data;
    e0_theta_r <= theta_use;
    e0_base_r  <= base_use;
  end

  // Look up the reference and the window per lane
  always_ff @(posedge i_clk) begin
    logic any_a;
    logic any_c;
    logic [N_W:0] first;
    logic [N_W:0] past;
    any_a = 1'b0;
    any_c = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      logic [FRAC_W+1:0] theta;
      logic [N_W:0] n;
      logic [5:0] sine_index;
      logic [5:0] hann_index;
      logic in_a;
      logic in_b;
      logic in_c;
      theta = e0_theta_r + (FRAC_W + 2)'(freq_r * l);
      n = (N_W + 1)'(e0_base_r) + (N_W + 1)'(l);
      sine_index = 6'((theta + (FRAC_W + 2)'(1 << (FRAC_W - 7))) >> (FRAC_W - 6));
      hann_index = 6'((theta + (FRAC_W + 2)'(1 << (FRAC_W - 5))) >> (FRAC_W - 4));
      in_a = n < (N_W + 1)'(limit_a_r);
      in_b = (n >= (N_W + 1)'(limit_b0_r)) && (n < (N_W + 1)'(limit_b1_r));
      in_c = (n >= (N_W + 1)'(limit_c0_r)) && (n < (N_W + 1)'(limit_c1_r));
      e1_x_r[l] <= $signed(e0_data_r[l]);
      e1_sin_r[l] <= SINE_TABLE[sine_index];
      e1_cos_r[l] <= SINE_TABLE[6'(sine_index+6'd16)];
      e1_hann_r[l] <= HANN_TABLE[hann_index];
      e1_in_r[l] <= e0_valid_r && (in_a || in_b || in_c);
      any_a = any_a | in_a;
      any_c = any_c | in_c;
    end

    // Tag the word with its window and mark each window's last word
    first = (N_W + 1)'(e0_base_r);
    past  = first + (N_W + 1)'(LANES);
    e1_window_r <= any_a ? 2'd0 : any_c ? 2'd2 : 2'd1;
    e1_end_r[0] <= e0_valid_r && first < (N_W + 1)'(limit_a_r) && past >= (N_W + 1)'(limit_a_r);
    e1_end_r[1] <= e0_valid_r && first < (N_W + 1)'(limit_b1_r) && past >= (N_W + 1)'(limit_b1_r);
    e1_end_r[2] <= e0_valid_r && first < (N_W + 1)'(limit_c1_r) && past >= (N_W + 1)'(limit_c1_r);
  end

  // Apply the Hann window
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      logic signed [SAMPLE_W+9:0] weighted;
      weighted = (SAMPLE_W + 10)'(e1_x_r[l]) * $signed({2'b00, e1_hann_r[l]});
      e2_xw_r[l]  <= e1_in_r[l] ? XW_W'((weighted + (SAMPLE_W + 10)'(128)) >>> 8) : '0;
      e2_cos_r[l] <= e1_cos_r[l];
      e2_sin_r[l] <= e1_sin_r[l];
    end
    e2_window_r <= e1_window_r;
    e2_end_r <= e1_end_r;
  end

  // Multiply by the reference
  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      e3_cos_r[l] <= PROD_W'(e2_xw_r[l]) * PROD_W'(e2_cos_r[l]);
      e3_sin_r[l] <= PROD_W'(e2_xw_r[l]) * PROD_W'(e2_sin_r[l]);
    end
    e3_window_r <= e2_window_r;
    e3_end_r <= e2_end_r;
  end

  // Sum the lanes
  always_ff @(posedge i_clk) begin
    logic signed [LANE_SUM_W-1:0] pair_cos[LANES/2];
    logic signed [LANE_SUM_W-1:0] pair_sin[LANES/2];
    for (int l = 0; l < LANES / 2; l++) begin
      pair_cos[l] = LANE_SUM_W'(e3_cos_r[2*l]) + LANE_SUM_W'(e3_cos_r[2*l+1]);
      pair_sin[l] = LANE_SUM_W'(e3_sin_r[2*l]) + LANE_SUM_W'(e3_sin_r[2*l+1]);
    end
    e4_cos_r <= (pair_cos[0] + pair_cos[1]) + (pair_cos[2] + pair_cos[3]);
    e4_sin_r <= (pair_sin[0] + pair_sin[1]) + (pair_sin[2] + pair_sin[3]);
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
      for (int w = 0; w < 3; w++) begin
        acc_cos_r[w] <= '0;
        acc_sin_r[w] <= '0;
      end
      go_r <= '0;
    end else if (live_r[4]) begin
      acc_cos_r[e4_window_r] <= acc_cos_r[e4_window_r] + ACC_W'(e4_cos_r);
      acc_sin_r[e4_window_r] <= acc_sin_r[e4_window_r] + ACC_W'(e4_sin_r);
      go_r <= e4_end_r;
    end else begin
      go_r <= '0;
    end
  end

  // Fold into the right half plane
  always_ff @(posedge i_clk) begin
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic [1:0] id;
    id = go_r[0] ? 2'd0 : go_r[1] ? 2'd1 : 2'd2;
    x  = CORDIC_W'(acc_cos_r[id]);
    y  = CORDIC_W'(acc_sin_r[id]);
    if (x < 0) begin
      cx_r[0] <= -x;
      cy_r[0] <= -y;
      cz_r[0] <= ANGLE_W'(1 << (ANGLE_W - 1));
    end else begin
      cx_r[0] <= x;
      cy_r[0] <= y;
      cz_r[0] <= '0;
    end
    cid_r[0] <= id;
    for (int s = 1; s <= CORDIC_STAGES; s++) begin
      cid_r[s] <= cid_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      cgo_r <= '0;
    end else begin
      cgo_r <= {cgo_r[CORDIC_STAGES-1:0], |go_r};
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
      state_r <= i_start ? EST_WAIT_A : EST_IDLE;
      freq_valid_r <= 1'b0;
      step_valid_r <= 1'b0;
      wait_r <= '0;
    end else begin
      freq_valid_r <= 1'b0;
      step_valid_r <= 1'b0;
      case (state_r)
        EST_WAIT_A: begin
          if (cgo_r[CORDIC_STAGES] && cid_r[CORDIC_STAGES] == 2'd0) begin
            angle_a_r <= cz_r[CORDIC_STAGES];
            state_r   <= EST_WAIT_B;
          end
        end
        EST_WAIT_B: begin
          if (cgo_r[CORDIC_STAGES] && cid_r[CORDIC_STAGES] == 2'd1) begin
            angle_b_r <= cz_r[CORDIC_STAGES];
            from_a_r  <= $signed(angle_a_r - cz_r[CORDIC_STAGES]);
            state_r   <= EST_WAIT_C;
          end
        end
        EST_WAIT_C: begin
          if (cgo_r[CORDIC_STAGES] && cid_r[CORDIC_STAGES] == 2'd2) begin
            from_c_r <= $signed(cz_r[CORDIC_STAGES] - angle_b_r);
            state_r  <= EST_THIRD;
          end
        end
        EST_THIRD: begin
          logic signed [DIFF_W-1:0] both;
          both = DIFF_W'(from_a_r) + DIFF_W'(from_c_r);
          third_r <= (DIFF_W + 17)'(both) * $signed({1'b0, THIRD});
          diff_r  <= DIFF_W'(from_c_r) - DIFF_W'(from_a_r);
          state_r <= EST_MID;
        end
        EST_MID: begin
          error_mid_r <= 16'(angle_b_r + ANGLE_W'(1 << (ANGLE_W - 3)) +
                             ANGLE_W'((third_r + (DIFF_W + 17)'(1 << 15)) >>> 16));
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
            elapsed_r <= $signed({1'b0, i_bit}) - (BIT_W + 1)'(CENTRE_B);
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
  // Expect the windows in order
  a_window_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == EST_WAIT_A && cgo_r[CORDIC_STAGES]) |-> cid_r[CORDIC_STAGES] == 2'd0);

  // Never start two rotations in one cycle
  a_one_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(go_r));

  // Issue the step after the frequency
  a_step_after_freq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_valid_r |-> $past(
      state_r
  ) == EST_STEP);
`endif

endmodule
