// Polyphase interpolator for one reader

module mk_itr_interp
  import mk_pkg::*;
  import mk_itr_pkg::*;
  import mk_itr_coef_pkg::*;
(
    input logic i_clk,

    // Instants and the samples around the window
    input logic        [         LANES-1:0][   POS_W-1:0] i_pos,
    input logic signed [      OFFSET_W-1:0]               i_offset,
    input logic signed [READER_DELAY_W-1:0]               i_delay,
    input logic        [        WINDOW-1:0][SAMPLE_W-1:0] i_window,
    input logic        [        WINDOW-1:0]               i_erase,

    // Baud samples three cycles later
    output logic [LANES-1:0][SAMPLE_W-1:0] o_data,
    output logic [LANES-1:0]               o_erase
);

  localparam int WHERE_W = POS_W + 2;
  localparam int BASE_W = WHERE_W - FRAC_W;
  localparam int PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int SUM_W = PRODUCT_W + 3;
  localparam int ROUND = 1 << (FRAC_W - PHASE_W - 1);

  logic signed [SAMPLE_W-1:0] tap_r[LANES][COEF_TAPS];
  coef_t coef_r[LANES][COEF_TAPS];
  logic [LANES-1:0] erase_a_r;
  logic signed [PRODUCT_W-1:0] product_r[LANES][COEF_TAPS];
  logic [LANES-1:0] erase_b_r;
  logic [LANES-1:0][SAMPLE_W-1:0] data_r;
  logic [LANES-1:0] erase_c_r;

  // Round each instant to a phase after the loop's offset and pick its taps
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      // Bits below the phase are dropped after rounding
      /* verilator lint_off UNUSEDSIGNAL */
      logic signed [WHERE_W-1:0] where;
      /* verilator lint_on UNUSEDSIGNAL */
      logic signed [BASE_W-1:0] base;
      logic [PHASE_W-1:0] phase;
      int first;
      where = ($signed({2'b00, i_pos[j]}) + WHERE_W'(i_offset)) +
          ((WHERE_W'(i_delay) <<< (FRAC_W - READER_DELAY_FRAC_W)) + WHERE_W'(ROUND));
      base = where[WHERE_W-1:FRAC_W];
      phase = where[FRAC_W-1-:PHASE_W];

      // Clamp lanes past the count, whose instants lie beyond the window
      first = int'(base) + LANES - 2;
      if (first > WINDOW - COEF_TAPS) begin
        first = WINDOW - COEF_TAPS;
      end else if (first < 0) begin
        first = 0;
      end
      for (int t = 0; t < COEF_TAPS; t++) begin
        tap_r[j][t]  <= $signed(i_window[first+t]);
        coef_r[j][t] <= COEF_TABLE[int'(phase)*COEF_TAPS+t];
      end
      erase_a_r[j] <= i_erase[first+2] | i_erase[first+3];
    end
  end

  // Multiply
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      for (int t = 0; t < COEF_TAPS; t++) begin
        product_r[j][t] <= PRODUCT_W'(tap_r[j][t]) * PRODUCT_W'(coef_r[j][t]);
      end
    end
    erase_b_r <= erase_a_r;
  end

  // Sum, round and saturate
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      logic signed [SUM_W-1:0] sum;
      logic signed [SUM_W-1:0] scaled;
      sum = (SUM_W'(product_r[j][0]) + SUM_W'(product_r[j][1])) +
          (SUM_W'(product_r[j][2]) + SUM_W'(product_r[j][3])) +
          (SUM_W'(product_r[j][4]) + SUM_W'(product_r[j][5]));
      scaled = (sum + SUM_W'(1 << (COEF_FRAC - 1))) >>> COEF_FRAC;
      if (scaled > SUM_W'(127)) begin
        data_r[j] <= 8'sd127;
      end else if (scaled < -SUM_W'(128)) begin
        data_r[j] <= -8'sd128;
      end else begin
        data_r[j] <= SAMPLE_W'(scaled);
      end
    end
    erase_c_r <= erase_b_r;
  end

  assign o_data  = data_r;
  assign o_erase = erase_c_r;

endmodule
