// Equalizer field layout

package mk_eq_pkg;

  localparam int TAPS = 16;
  localparam int TAP_W = 12;
  localparam int TARGET_W = 8;
  localparam int ERR_W = 11;
  localparam int ENERGY_ACC_W = 36;
  localparam int ENERGY_BEATS = 4096;
  localparam int ENERGY_SHIFT = 15;

  // LMS working values and their extra fraction bits
  localparam int TAP_FRAC = 12;
  localparam int TAP_ACC_W = TAP_W + TAP_FRAC;
  localparam int TARGET_FRAC = 10;
  localparam int TARGET_ACC_W = TARGET_W + TARGET_FRAC;
  localparam int EQ_FIFO_DEPTH = 8;
  localparam int LIMIT_W = 7;

  // Row 8 fields
  typedef struct packed {
    logic [LIMIT_W-1:0] g2_limit;
    logic [LIMIT_W-1:0] g1_limit;
    logic               freeze_target;
    logic               freeze_fir;
    logic [3:0]         mu_target;
    logic [3:0]         mu_fir;
  } eq_ctrl_t;

  // Rounding constant of a right shift
  function automatic logic [15:0] round_half(input logic [3:0] shift);
    return (shift == 4'd0) ? 16'd0 : 16'(1) << (shift - 4'd1);
  endfunction

  // Tap step, saturated to the accumulator width
  function automatic logic signed [TAP_ACC_W-1:0] tap_step(input logic signed [TAP_ACC_W-1:0] acc,
                                                           input logic signed [TAP_ACC_W-2:0] grad,
                                                           input logic [3:0] shift);
    logic signed [TAP_ACC_W:0] sum;
    sum = (TAP_ACC_W + 1)'(acc) - (TAP_ACC_W + 1)'(grad >>> shift);
    if (sum > (TAP_ACC_W + 1)'((1 << (TAP_ACC_W - 1)) - 1)) begin
      return TAP_ACC_W'((1 << (TAP_ACC_W - 1)) - 1);
    end else if (sum < -(TAP_ACC_W + 1)'(1 << (TAP_ACC_W - 1))) begin
      return TAP_ACC_W'(-(1 << (TAP_ACC_W - 1)));
    end
    return TAP_ACC_W'(sum);
  endfunction

  // Target step, clamped to the programmed limit
  function automatic logic signed [TARGET_ACC_W-1:0] target_step(
      input logic signed [TARGET_ACC_W-1:0] acc, input logic signed [ERR_W+4:0] grad,
      input logic [3:0] shift, input logic [LIMIT_W-1:0] limit);
    logic signed [TARGET_ACC_W:0] sum;
    logic signed [TARGET_ACC_W:0] high;
    logic signed [TARGET_ACC_W:0] low;
    sum  = (TARGET_ACC_W + 1)'(acc) + (TARGET_ACC_W + 1)'(grad >>> shift);
    high = (TARGET_ACC_W + 1)'({limit, TARGET_FRAC'('1)});
    low  = -(TARGET_ACC_W + 1)'({limit, TARGET_FRAC'(0)});
    if (sum > high) begin
      return TARGET_ACC_W'(high);
    end else if (sum < low) begin
      return TARGET_ACC_W'(low);
    end
    return TARGET_ACC_W'(sum);
  endfunction

endpackage
