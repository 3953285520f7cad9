// Servo burst DFT

module mk_servo_dft
  import mk_pkg::*;
  import mk_servo_pkg::*;
#(
    parameter int DELAY = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // Word at the input stage
    input logic signed [LANES-1:0][SAMPLE_W-1:0] i_x,

    // Window control, DELAY + 1 cycles after the word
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

  logic clear_r;
  logic [BURSTS-1:0] active_r;
  logic [BURSTS-1:0] negate_r;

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

  // Register the window control ahead of the adders
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r  <= 1'b0;
      active_r <= '0;
      negate_r <= '0;
    end else begin
      clear_r  <= i_clear;
      active_r <= i_active;
      negate_r <= i_negate;
    end
  end

  // Accumulate each burst with the alternating sign, negating by inversion and carry in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      i_acc_r <= '0;
      q_acc_r <= '0;
    end else begin
      for (int x = 0; x < BURSTS; x++) begin
        logic [ACC_W-1:0] i_base;
        logic [ACC_W-1:0] q_base;
        logic [ACC_W-1:0] i_step;
        logic [ACC_W-1:0] q_step;
        logic [ACC_W-1:0] carry;
        i_base = clear_r ? '0 : i_acc_r[x];
        q_base = clear_r ? '0 : q_acc_r[x];
        i_step = active_r[x] ? (ACC_W'(cos_word_r[DELAY-1]) ^ {ACC_W{negate_r[x]}}) : '0;
        q_step = active_r[x] ? (ACC_W'(sin_word_r[DELAY-1]) ^ {ACC_W{negate_r[x]}}) : '0;
        carry  = ACC_W'(active_r[x] && negate_r[x]);
        i_acc_r[x] <= i_base + i_step + carry;
        q_acc_r[x] <= q_base + q_step + carry;
      end
    end
  end

  assign o_i = i_acc_r;
  assign o_q = q_acc_r;

`ifndef SYNTHESIS
  // A burst is negated only inside its window
  a_negate_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (negate_r & ~active_r) == '0);
`endif

endmodule
