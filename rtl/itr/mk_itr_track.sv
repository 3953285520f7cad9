// Tracking loop filter

module mk_itr_track
  import mk_pkg::*;
  import mk_itr_pkg::*;
#(
    parameter int READERS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Baud samples of both readers, tracked flags of reader 0
    // Reader 1's samples and the flag are left unread in a one-reader build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [            1:0][LANES-1:0][SAMPLE_W-1:0] i_data,
    input logic [OUT_COUNT_W-1:0]                          i_count,
    input logic [      LANES-1:0]                          i_track,
    input logic                                            i_both,
    /* verilator lint_on UNUSEDSIGNAL */

    // Zone gains and short equalizer
    input logic signed [            7:0] i_tap,
    input logic        [   WEIGHT_W-1:0] i_weight0,
    input logic        [   WEIGHT_W-1:0] i_weight1,
    input logic        [     GAIN_W-1:0] i_kp,
    input logic        [GAIN_FRAC_W-1:0] i_kp_frac,
    input logic        [     GAIN_W-1:0] i_ki,
    input logic        [GAIN_FRAC_W-1:0] i_ki_frac,

    // Next zone's slicer threshold and its load
    input logic       i_threshold_load,
    input logic [7:0] i_threshold,

    // Acquisition gains for windows flagged with the samples
    input logic                   i_acquire,
    input logic [     GAIN_W-1:0] i_kp_acq,
    input logic [GAIN_FRAC_W-1:0] i_kp_acq_frac,
    input logic [     GAIN_W-1:0] i_ki_acq,
    input logic [GAIN_FRAC_W-1:0] i_ki_acq_frac,

    // Integrator load and clear
    input logic                     i_clear,
    input logic                     i_load,
    input logic signed [FREQ_W-1:0] i_load_value,

    // Loop outputs
    output logic signed [      FREQ_W-1:0] o_freq,
    output logic signed [LOOP_PHASE_W-1:0] o_phase
);

  localparam int SCALED_W = ERROR_W + GAIN_FRAC_W + 1;
  localparam int WIDE_W = SCALED_W + FRAC_W + 2;
  localparam logic signed [WIDE_W-1:0] FREQ_HIGH = WIDE_W'((64'sd1 <<< (FREQ_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] FREQ_LOW = -WIDE_W'(64'sd1 <<< (FREQ_W - 1));
  localparam logic signed [WIDE_W-1:0] PHASE_HIGH = WIDE_W'((64'sd1 <<< (LOOP_PHASE_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] PHASE_LOW = -WIDE_W'(64'sd1 <<< (LOOP_PHASE_W - 1));

  logic [7:0] threshold_r;
  logic signed [ERROR_W-1:0] reader_sum[2];
  logic signed [ERROR_W-1:0] error_sum;
  logic signed [ERROR_W-1:0] error_r;
  logic signed [FREQ_W-1:0] freq_r;
  logic signed [LOOP_PHASE_W-1:0] phase_r;
  logic signed [WIDE_W-1:0] phase_step;
  logic signed [WIDE_W-1:0] freq_step;
  logic signed [WIDE_W-1:0] freq_sum;
  logic combine;
  logic acquire_r;
  logic acquire_last_r;
  logic [GAIN_W-1:0] kp;
  logic [GAIN_FRAC_W-1:0] kp_frac;
  logic [GAIN_W-1:0] ki;
  logic [GAIN_FRAC_W-1:0] ki_frac;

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

  // Keep the slicer threshold in this module, because it starts the loop's
  // longest path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      threshold_r <= '0;
    end else if (i_threshold_load) begin
      threshold_r <= i_threshold;
    end
  end

  // Combine the readers ahead of reader 0's short path when a weight is set
  assign combine = (READERS == 2) && i_both && (i_weight0 != '0 || i_weight1 != '0);

  // Form each reader's terms
  for (genvar r = 0; r < 2; r++) begin : g_reader
    if (r < READERS) begin : g_on
      mk_itr_detect #(
          .COMBINE((r == 0 && READERS == 2) ? 1 : 0)
      ) u_detect (
          .i_clk      (i_clk),
          .i_rst_n    (i_rst_n),
          .i_data     (i_data[r]),
          .i_count    (i_count),
          .i_track    (i_track),
          .i_other    (i_data[1]),
          .i_combine  (combine),
          .i_weight0  (i_weight0),
          .i_weight1  (i_weight1),
          .i_tap      (i_tap),
          .i_threshold(threshold_r),
          .o_sum      (reader_sum[r])
      );
    end else begin : g_off
      assign reader_sum[r] = '0;
    end
  end

  // Add reader 1's terms when the zone uses both readers uncombined
  assign error_sum = reader_sum[0] + ((i_both && !combine) ? reader_sum[1] : '0);

  // Follow the window's acquisition flag to its error and to the registered
  // error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acquire_r <= 1'b0;
      acquire_last_r <= 1'b0;
    end else begin
      acquire_r <= i_acquire;
      acquire_last_r <= acquire_r;
    end
  end

  // Pick each gain pair by the flag of the window behind the error
  assign kp = acquire_r ? i_kp_acq : i_kp;
  assign kp_frac = acquire_r ? i_kp_acq_frac : i_kp_frac;
  assign ki = acquire_last_r ? i_ki_acq : i_ki;
  assign ki_frac = acquire_last_r ? i_ki_acq_frac : i_ki_frac;

  // Scale the fresh error by the phase gain and the registered one by the
  // frequency gain
  assign phase_step = gain_step(error_sum, kp, kp_frac);
  assign freq_step = gain_step(error_r, ki, ki_frac);
  assign freq_sum = WIDE_W'(freq_r) + freq_step;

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
