// Servo burst amplitudes and position error

module mk_servo_pes
  import mk_servo_pkg::*;
  import mk_servo_rec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Finished burst sums
    input logic                                i_valid,
    input logic signed [BURSTS-1:0][ACC_W-1:0] i_i,
    input logic signed [BURSTS-1:0][ACC_W-1:0] i_q,
    input logic        [       3:0]            i_shift,

    // Results, STAGES cycles after i_valid
    output logic                                o_valid,
    output logic        [BURSTS-1:0][AMP_W-1:0] o_amp,
    output logic signed [       1:0][PES_W-1:0] o_pes
);

  localparam int STAGES = 8 + CORDIC_STEPS;
  localparam int CORDIC_W = ACC_W + 3;
  localparam int STEP_W = $clog2(CORDIC_STEPS);
  localparam int SUM_W = AMP_W + 1;
  localparam int LEAD_W = $clog2(SUM_W);
  localparam int MANT_W = 9;
  localparam int PROD_W = SUM_W + REC_W + 1;
  localparam int PAIRS = 2;

  logic [STAGES-1:0] valid_r;

  // CORDIC state
  logic run_r;
  logic [STEP_W-1:0] step_r;
  logic [BURSTS-1:0][CORDIC_W-1:0] x_r;
  logic [BURSTS-1:0][CORDIC_W-1:0] y_r;
  logic [BURSTS-1:0][AMP_W-1:0] amp_r;

  // Normalization stages per pair
  logic [PAIRS-1:0][SUM_W-1:0] sum_r;
  logic signed [PAIRS-1:0][SUM_W-1:0] diff_r;
  logic [PAIRS-1:0][SUM_W-1:0] sum_l_r;
  logic signed [PAIRS-1:0][SUM_W-1:0] diff_l_r;
  logic [PAIRS-1:0][LEAD_W-1:0] lead_l_r;
  logic [PAIRS-1:0] zero_l_r;
  logic [PAIRS-1:0][MANT_W-1:0] mant_r;
  logic signed [PAIRS-1:0][SUM_W-1:0] diff_m_r;
  logic [PAIRS-1:0][LEAD_W-1:0] lead_m_r;
  logic [PAIRS-1:0] zero_m_r;
  logic [PAIRS-1:0][REC_W-1:0] rec_r;
  logic signed [PAIRS-1:0][SUM_W-1:0] diff_t_r;
  logic [PAIRS-1:0][LEAD_W-1:0] lead_t_r;
  logic [PAIRS-1:0] zero_t_r;
  logic signed [PAIRS-1:0][PROD_W-1:0] prod_r;
  logic [PAIRS-1:0][LEAD_W-1:0] lead_p_r;
  logic [PAIRS-1:0] zero_p_r;
  logic signed [PAIRS-1:0][PES_W-1:0] pes_r;

  // Move the valid flag along
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Run the vectoring steps, one per cycle, after loading the absolute sums
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= 1'b0;
      step_r <= '0;
    end else if (i_valid) begin
      run_r  <= 1'b1;
      step_r <= '0;
    end else if (run_r) begin
      run_r  <= step_r != STEP_W'(CORDIC_STEPS - 1);
      step_r <= step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int x = 0; x < BURSTS; x++) begin
      if (i_valid) begin
        x_r[x] <= ($signed(i_i[x]) < 0) ? -CORDIC_W'($signed(i_i[x])) : CORDIC_W'($signed(i_i[x]));
        y_r[x] <= ($signed(i_q[x]) < 0) ? -CORDIC_W'($signed(i_q[x])) : CORDIC_W'($signed(i_q[x]));
      end else if (run_r) begin
        logic signed [CORDIC_W-1:0] x_now;
        logic signed [CORDIC_W-1:0] y_now;
        x_now = $signed(x_r[x]);
        y_now = $signed(y_r[x]);
        if (y_now >= 0) begin
          x_r[x] <= x_now + (y_now >>> step_r);
          y_r[x] <= y_now - (x_now >>> step_r);
        end else begin
          x_r[x] <= x_now - (y_now >>> step_r);
          y_r[x] <= y_now + (x_now >>> step_r);
        end
      end
    end
  end

  // Scale and saturate the amplitudes
  always_ff @(posedge i_clk) begin
    for (int x = 0; x < BURSTS; x++) begin
      logic [CORDIC_W-1:0] scaled;
      scaled = CORDIC_W'(x_r[x]) >> i_shift;
      amp_r[x] <= (scaled > CORDIC_W'({AMP_W{1'b1}})) ? {AMP_W{1'b1}} : AMP_W'(scaled);
    end
  end

  // Form sum and difference of A, B and of C, D
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      sum_r[p]  <= SUM_W'(amp_r[2*p]) + SUM_W'(amp_r[2*p+1]);
      diff_r[p] <= SUM_W'(amp_r[2*p]) - SUM_W'(amp_r[2*p+1]);
    end
  end

  // Find the leading one of the sum
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      logic [LEAD_W-1:0] lead;
      lead = '0;
      for (int b = 0; b < SUM_W; b++) begin
        if (sum_r[p][b]) begin
          lead = LEAD_W'(b);
        end
      end
      lead_l_r[p] <= lead;
      zero_l_r[p] <= (sum_r[p] == '0);
      sum_l_r[p]  <= sum_r[p];
      diff_l_r[p] <= diff_r[p];
    end
  end

  // Normalize the sum to a 9-bit mantissa
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      mant_r[p]   <= MANT_W'({sum_l_r[p], {MANT_W{1'b0}}} >> (lead_l_r[p] + 1'b1));
      diff_m_r[p] <= diff_l_r[p];
      lead_m_r[p] <= lead_l_r[p];
      zero_m_r[p] <= zero_l_r[p];
    end
  end

  // Look up the reciprocal
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      rec_r[p]    <= REC_TABLE[mant_r[p][MANT_W-2:0]];
      diff_t_r[p] <= diff_m_r[p];
      lead_t_r[p] <= lead_m_r[p];
      zero_t_r[p] <= zero_m_r[p];
    end
  end

  // Multiply the difference by the reciprocal
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      prod_r[p]   <= PROD_W'($signed(diff_t_r[p])) * PROD_W'($signed({1'b0, rec_r[p]}));
      lead_p_r[p] <= lead_t_r[p];
      zero_p_r[p] <= zero_t_r[p];
    end
  end

  // Round and shift to Q1.14
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PAIRS; p++) begin
      logic signed [PROD_W-1:0] rounded;
      rounded = $signed(prod_r[p]) + (PROD_W'(1) <<< (lead_p_r[p] + 1'b1));
      pes_r[p] <= zero_p_r[p] ? '0 : PES_W'(rounded >>> (lead_p_r[p] + LEAD_W'(2)));
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_amp   = amp_r;
  assign o_pes   = pes_r;

`ifndef SYNTHESIS
  // The mantissa always has its top bit set
  a_mantissa_normal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGES-4] && !zero_m_r[0] |-> mant_r[0][MANT_W-1]);

  // A new frame never meets the vectoring steps of the last one
  a_cordic_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !run_r);

  // The vectoring steps keep the magnitude positive
  a_cordic_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> !x_r[0][CORDIC_W-1] && !x_r[BURSTS-1][CORDIC_W-1]);

  // The result fits Q1.14 with a little headroom
  a_pes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[STAGES-1] |-> ($signed(
      pes_r[0]
  ) <= 16'sd16640) && ($signed(
      pes_r[0]
  ) >= -16'sd16640));
`endif

endmodule
