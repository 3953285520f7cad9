// Timing recovery NCO

module mk_itr_nco
  import mk_pkg::*;
  import mk_itr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Gate window control
    input logic i_restart,

    // Period and corrections
    input logic        [     RATIO_W-1:0] i_ratio,
    input logic signed [      FREQ_W-1:0] i_freq,
    input logic signed [LOOP_PHASE_W-1:0] i_phase,
    input logic                           i_step_valid,
    input logic        [        MU_W-1:0] i_step,

    // Baud instants of the current window
    output logic [      LANES-1:0][POS_W-1:0] o_pos,
    output logic [OUT_COUNT_W-1:0]            o_count,
    output logic [      BIT_W-1:0]            o_bit
);

  localparam logic [POS_W-1:0] WINDOW_END = POS_W'(LANES) << FRAC_W;
  localparam logic [RATIO_W+1:0] PERIOD_MIN = (RATIO_W + 2)'(1) << FRAC_W;
  localparam logic [RATIO_W+1:0] PERIOD_MAX = ((RATIO_W + 2)'(4) << FRAC_W) - 1'b1;

  logic [RATIO_W+1:0] period;
  logic [POS_W-1:0] multiple_r[LANES+1];
  logic [MU_W-1:0] mu_r;
  logic [MU_W-1:0] mu_nxt;
  logic [MU_W-1:0] mu_use;
  logic [BIT_W-1:0] bit_r;
  logic [BIT_W-1:0] bit_use;
  logic [BIT_W-1:0] bit_nxt;
  logic [POS_W-1:0] pos[LANES+1];
  logic [OUT_COUNT_W-1:0] count;
  logic signed [POS_W+2:0] next_mu;

  // Clamp the period to one sample and below four
  always_comb begin
    logic signed [RATIO_W+1:0] sum;
    sum = $signed({2'b00, i_ratio}) + (RATIO_W + 2)'(i_freq);
    if (sum < $signed(PERIOD_MIN)) begin
      period = PERIOD_MIN;
    end else if (sum > $signed(PERIOD_MAX)) begin
      period = PERIOD_MAX;
    end else begin
      period = sum;
    end
  end

  // Register the multiples of the period
  // Reset loads the multiples of one sample, because a one-cycle reset would
  // otherwise leave the first window on a period formed before it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k <= LANES; k++) begin
        multiple_r[k] <= POS_W'(k) << FRAC_W;
      end
    end else begin
      multiple_r[0] <= '0;
      multiple_r[1] <= POS_W'(period);
      multiple_r[2] <= POS_W'(period) << 1;
      multiple_r[3] <= POS_W'(period) + (POS_W'(period) << 1);
      multiple_r[4] <= POS_W'(period) << 2;
      multiple_r[5] <= POS_W'(period) + (POS_W'(period) << 2);
      multiple_r[6] <= (POS_W'(period) << 1) + (POS_W'(period) << 2);
      multiple_r[7] <= (POS_W'(period) << 3) - POS_W'(period);
      multiple_r[8] <= POS_W'(period) << 3;
    end
  end

  // Lay the instants of this window
  assign mu_use  = i_restart ? '0 : mu_r;
  assign bit_use = i_restart ? '0 : bit_r;

  always_comb begin
    count = '0;
    for (int k = 0; k <= LANES; k++) begin
      pos[k] = POS_W'(mu_use) + multiple_r[k];
    end
    for (int k = 0; k < LANES; k++) begin
      if (pos[k] < WINDOW_END) begin
        count = OUT_COUNT_W'(k + 1);
      end
    end
  end

  // Carry the first instant past the window
  always_comb begin
    next_mu = $signed({3'b000, pos[count]}) - $signed({3'b000, WINDOW_END}) + (POS_W + 3)'(i_phase);
    if (i_step_valid) begin
      next_mu = next_mu + $signed({4'b0000, i_step});
    end
    if (next_mu < 0) begin
      mu_nxt = '0;
    end else if (next_mu > $signed({3'b000, POS_W'({MU_W{1'b1}})})) begin
      mu_nxt = '1;
    end else begin
      mu_nxt = MU_W'(next_mu);
    end
    bit_nxt = (bit_use > ~BIT_W'(LANES)) ? '1 : bit_use + BIT_W'(count);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mu_r  <= '0;
      bit_r <= '0;
    end else begin
      mu_r  <= mu_nxt;
      bit_r <= bit_nxt;
    end
  end

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      o_pos[k] = pos[k];
    end
  end
  assign o_count = count;
  assign o_bit   = bit_use;

`ifndef SYNTHESIS
  // Keep between two and eight instants in a window that starts in its first
  // half. A phase gain far above the recommended one can carry mu past the
  // window, which then yields none.
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mu_use < (MU_W'(LANES / 2) << FRAC_W) |-> count >= OUT_COUNT_W'(2) && count <= OUT_COUNT_W'(LANES));

  // Never leave an instant of the window unlaid
  a_no_lost_instant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pos[LANES] >= WINDOW_END);
`endif

endmodule
