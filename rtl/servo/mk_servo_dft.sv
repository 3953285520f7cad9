// Servo burst DFT

module mk_servo_dft
  import mk_pkg::*;
  import mk_servo_pkg::*;
#(
    parameter int DELAY = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Word at the input stage
    input logic signed [LANES-1:0][SAMPLE_W-1:0] i_x,

    // Window control, DELAY + 2 cycles after the word
    input logic              i_clear,
    input logic [BURSTS-1:0] i_active,
    input logic [BURSTS-1:0] i_negate,

    output logic signed [BURSTS-1:0][ACC_W-1:0] o_i,
    output logic signed [BURSTS-1:0][ACC_W-1:0] o_q
);

  localparam int PROD_W = 16;
  localparam int HALF = LANES / 2;

  // Products, half sums and word sums
  logic signed [PROD_W-1:0] cos_r[LANES];
  logic signed [PROD_W-1:0] sin_r[LANES];
  logic signed [PART_W-1:0] cos_half_r[2];
  logic signed [PART_W-1:0] sin_half_r[2];
  logic signed [PART_W-1:0] cos_word_r[DELAY];
  logic signed [PART_W-1:0] sin_word_r[DELAY];

  logic signed [BURSTS-1:0][ACC_W-1:0] i_acc_r;
  logic signed [BURSTS-1:0][ACC_W-1:0] q_acc_r;

  // Multiply by the coefficients
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      cos_r[i] <= PROD_W'($signed(i_x[i])) * PROD_W'(DFT_COS[i]);
      sin_r[i] <= PROD_W'($signed(i_x[i])) * PROD_W'(DFT_SIN[i]);
    end
  end

  // Add each half of the word
  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      logic signed [PART_W-1:0] cos_sum;
      logic signed [PART_W-1:0] sin_sum;
      cos_sum = '0;
      sin_sum = '0;
      for (int i = 0; i < HALF; i++) begin
        cos_sum = cos_sum + PART_W'(cos_r[h*HALF+i]);
        sin_sum = sin_sum + PART_W'(sin_r[h*HALF+i]);
      end
      cos_half_r[h] <= cos_sum;
      sin_half_r[h] <= sin_sum;
    end
  end

  // Add the halves and wait for the window control
  always_ff @(posedge i_clk) begin
    cos_word_r[0] <= cos_half_r[0] + cos_half_r[1];
    sin_word_r[0] <= sin_half_r[0] + sin_half_r[1];
    for (int k = 1; k < DELAY; k++) begin
      cos_word_r[k] <= cos_word_r[k-1];
      sin_word_r[k] <= sin_word_r[k-1];
    end
  end

  // Accumulate each burst with the alternating sign
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i_acc_r <= '0;
      q_acc_r <= '0;
    end else begin
      for (int x = 0; x < BURSTS; x++) begin
        logic signed [ACC_W-1:0] i_base;
        logic signed [ACC_W-1:0] q_base;
        logic signed [ACC_W-1:0] i_step;
        logic signed [ACC_W-1:0] q_step;
        i_base = i_clear ? '0 : i_acc_r[x];
        q_base = i_clear ? '0 : q_acc_r[x];
        i_step = i_negate[x] ? -ACC_W'(cos_word_r[DELAY-1]) : ACC_W'(cos_word_r[DELAY-1]);
        q_step = i_negate[x] ? -ACC_W'(sin_word_r[DELAY-1]) : ACC_W'(sin_word_r[DELAY-1]);
        i_acc_r[x] <= i_active[x] ? i_base + i_step : i_base;
        q_acc_r[x] <= i_active[x] ? q_base + q_step : q_base;
      end
    end
  end

  assign o_i = i_acc_r;
  assign o_q = q_acc_r;

`ifndef SYNTHESIS
  // A burst is negated only inside its window
  a_negate_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_negate & ~i_active) == '0);
`endif

endmodule
