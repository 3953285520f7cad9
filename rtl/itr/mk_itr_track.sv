// Mueller-Muller tracking path and loop filter

module mk_itr_track
  import mk_pkg::*;
  import mk_itr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Reader-0 baud samples
    input logic [      LANES-1:0][SAMPLE_W-1:0] i_data,
    input logic [OUT_COUNT_W-1:0]               i_count,
    input logic [      LANES-1:0]               i_track,

    // Zone gains and short equalizer
    input logic signed [            7:0] i_tap,
    input logic        [            7:0] i_threshold,
    input logic        [     GAIN_W-1:0] i_kp,
    input logic        [GAIN_FRAC_W-1:0] i_kp_frac,
    input logic        [     GAIN_W-1:0] i_ki,
    input logic        [GAIN_FRAC_W-1:0] i_ki_frac,

    // Integrator load and clear
    input logic                     i_clear,
    input logic                     i_load,
    input logic signed [FREQ_W-1:0] i_load_value,

    // Loop outputs
    output logic signed [      FREQ_W-1:0] o_freq,
    output logic signed [LOOP_PHASE_W-1:0] o_phase
);

  localparam int Z_W = SAMPLE_W + 3;
  localparam int TERM_W = Z_W + 1;
  localparam int SCALED_W = ERROR_W + GAIN_FRAC_W + 1;
  localparam int WIDE_W = SCALED_W + FRAC_W + 2;
  localparam logic signed [WIDE_W-1:0] FREQ_HIGH = WIDE_W'((64'sd1 <<< (FREQ_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] FREQ_LOW = -WIDE_W'(64'sd1 <<< (FREQ_W - 1));
  localparam logic signed [WIDE_W-1:0] PHASE_HIGH = WIDE_W'((64'sd1 <<< (LOOP_PHASE_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] PHASE_LOW = -WIDE_W'(64'sd1 <<< (LOOP_PHASE_W - 1));

  logic signed [SAMPLE_W-1:0] hist_r[2];
  logic [1:0] hist_track_r;
  logic signed [Z_W-1:0] z_r[LANES];
  logic [LANES-1:0] z_track_r;
  logic [OUT_COUNT_W-1:0] z_count_r;
  logic signed [Z_W-1:0] last_z_r;
  logic signed [1:0] last_d_r;
  logic last_track_r;
  logic signed [1:0] decision[LANES];
  logic signed [TERM_W-1:0] term[LANES];
  logic signed [ERROR_W-1:0] error_sum;
  logic signed [ERROR_W-1:0] error_r;
  logic signed [FREQ_W-1:0] freq_r;
  logic signed [LOOP_PHASE_W-1:0] phase_r;
  logic signed [WIDE_W-1:0] phase_step;
  logic signed [WIDE_W-1:0] freq_step;
  logic signed [WIDE_W-1:0] freq_sum;

  // Apply a mantissa of 1 to 1.75 and a rounded power of two
  function automatic logic signed [WIDE_W-1:0] gain_step(input logic signed [ERROR_W-1:0] error,
                                                         input logic [GAIN_W-1:0] shift,
                                                         input logic [GAIN_FRAC_W-1:0] fraction);
    logic signed [SCALED_W-1:0] scaled;
    logic signed [WIDE_W-1:0] round;
    logic [GAIN_W:0] round_at;
    scaled = SCALED_W'(error) * SCALED_W'($signed({2'b01, fraction}));
    round_at = {1'b0, shift} + 1'b1;
    round = $signed(WIDE_W'(1) << round_at);
    return ((WIDE_W'(scaled) <<< FRAC_W) + round) >>> (round_at + 1'b1);
  endfunction

  // Filter with the symmetric short equalizer
  always_ff @(posedge i_clk) begin
    logic signed [SAMPLE_W-1:0] ext[LANES+2];
    logic [LANES+1:0] ext_track;
    ext[0] = hist_r[0];
    ext[1] = hist_r[1];
    ext_track[1:0] = hist_track_r;
    for (int j = 0; j < LANES; j++) begin
      ext[j+2] = $signed(i_data[j]);
      ext_track[j+2] = i_track[j] && (OUT_COUNT_W'(j) < i_count);
    end
    for (int i = 0; i < LANES; i++) begin
      logic signed [  SAMPLE_W:0] outer;
      logic signed [SAMPLE_W+8:0] product;
      outer   = (SAMPLE_W + 1)'(ext[i]) + (SAMPLE_W + 1)'(ext[i+2]);
      product = (SAMPLE_W + 9)'(outer) * (SAMPLE_W + 9)'(i_tap);
      z_r[i] <= Z_W'(ext[i+1]) + Z_W'((product + (SAMPLE_W + 9)'(32)) >>> 6);
    end

    // Clear the flags in reset, because the inputs of a one-cycle reset
    // still hold the state from before it
    if (!i_rst_n) begin
      z_track_r <= '0;
      z_count_r <= '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        z_track_r[i] <= ext_track[i] & ext_track[i+1] & ext_track[i+2];
      end
      z_count_r <= i_count;
    end
  end

  // Keep the last two samples for the next window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_track_r <= '0;
    end else begin
      if (i_count == OUT_COUNT_W'(1)) begin
        hist_r[0] <= hist_r[1];
        hist_r[1] <= $signed(i_data[0]);
        hist_track_r <= {i_track[0], hist_track_r[1]};
      end
      for (int j = 2; j <= LANES; j++) begin
        if (i_count == OUT_COUNT_W'(j)) begin
          hist_r[0] <= $signed(i_data[j-2]);
          hist_r[1] <= $signed(i_data[j-1]);
          hist_track_r <= {i_track[j-1], i_track[j-2]};
        end
      end
    end
  end

  // Slice each lane
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (z_r[i] > $signed({3'b000, i_threshold})) begin
        decision[i] = 2'sd1;
      end else if (z_r[i] < -$signed({3'b000, i_threshold})) begin
        decision[i] = -2'sd1;
      end else begin
        decision[i] = 2'sd0;
      end
    end
  end

  // Form each lane's Mueller-Muller term against the lane before it
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [Z_W-1:0] z_prev;
      logic signed [1:0] d_prev;
      logic track_prev;
      z_prev = (i == 0) ? last_z_r : z_r[(i+LANES-1)%LANES];
      d_prev = (i == 0) ? last_d_r : decision[(i+LANES-1)%LANES];
      track_prev = (i == 0) ? last_track_r : z_track_r[(i+LANES-1)%LANES];
      term[i] = TERM_W'(z_r[i]) * TERM_W'(d_prev) - TERM_W'(z_prev) * TERM_W'(decision[i]);
      if (OUT_COUNT_W'(i) >= z_count_r || !z_track_r[i] || !track_prev) begin
        term[i] = '0;
      end
    end
  end

  // Sum the terms
  always_comb begin
    logic signed [ERROR_W-1:0] pair[LANES/2];
    for (int i = 0; i < LANES / 2; i++) begin
      pair[i] = ERROR_W'(term[2*i]) + ERROR_W'(term[2*i+1]);
    end
    error_sum = (pair[0] + pair[1]) + (pair[2] + pair[3]);
  end

  // Keep the last lane for the next window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_track_r <= 1'b0;
    end else begin
      for (int j = 1; j <= LANES; j++) begin
        if (z_count_r == OUT_COUNT_W'(j)) begin
          last_z_r <= z_r[j-1];
          last_d_r <= decision[j-1];
          last_track_r <= z_track_r[j-1];
        end
      end
    end
  end

  // Scale the fresh error by the phase gain and the registered one by the
  // frequency gain
  assign phase_step = gain_step(error_sum, i_kp, i_kp_frac);
  assign freq_step  = gain_step(error_r, i_ki, i_ki_frac);
  assign freq_sum   = WIDE_W'(freq_r) + freq_step;

  // Saturate the phase and integrate the frequency
  // Low gains are legal and can push both past their widths. The phase is
  // held to one bit more than mu, which is enough for the clamp of mu to
  // match an unlimited phase.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      error_r <= '0;
      freq_r  <= '0;
      phase_r <= '0;
    end else begin
      error_r <= error_sum;
      if (phase_step > PHASE_HIGH) begin
        phase_r <= LOOP_PHASE_W'(PHASE_HIGH);
      end else if (phase_step < PHASE_LOW) begin
        phase_r <= LOOP_PHASE_W'(PHASE_LOW);
      end else begin
        phase_r <= LOOP_PHASE_W'(phase_step);
      end
      if (i_load) begin
        freq_r <= i_load_value;
      end else if (freq_sum > FREQ_HIGH) begin
        freq_r <= FREQ_W'(FREQ_HIGH);
      end else if (freq_sum < FREQ_LOW) begin
        freq_r <= FREQ_W'(FREQ_LOW);
      end else begin
        freq_r <= FREQ_W'(freq_sum);
      end
    end
  end

  assign o_freq  = freq_r;
  assign o_phase = phase_r;

`ifndef SYNTHESIS
  logic signed [FREQ_W-1:0] freq_before_r;
  logic integrated_r;
  logic step_up_r;
  logic updated_r;
  logic phase_down_r;

  // Keep the previous update for the checks
  always_ff @(posedge i_clk) begin
    freq_before_r <= freq_r;
    integrated_r <= i_rst_n && !i_clear && !i_load;
    step_up_r <= freq_step >= 0;
    updated_r <= i_rst_n && !i_clear;
    phase_down_r <= phase_step < 0;
  end

  // Move the integrator toward its step and never wrap
  a_freq_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      integrated_r && step_up_r |-> freq_r >= freq_before_r);

  a_freq_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      integrated_r && !step_up_r |-> freq_r <= freq_before_r);

  // Keep the sign of the phase step
  a_phase_sign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      updated_r |-> (phase_r < 0) == phase_down_r);
`endif

endmodule
