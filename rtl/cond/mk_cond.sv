// Read signal conditioning

module mk_cond
  import mk_pkg::*;
  import mk_cond_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic  [LANES-1:0][ADC_W-1:0] i_adc,
    input mark_t                        i_mark,
    input zrow_t                        i_zrow,

    output logic  [LANES-1:0][SAMPLE_W-1:0] o_x,
    output logic  [LANES-1:0]               o_erase,
    output mark_t                           o_mark
);

  localparam int STAGES = 7;
  localparam int SUM_X_W = X_W + 3;
  localparam int DELTA_B_W = SUM_X_W + B_FRAC;
  localparam int ERR_W = 11;
  localparam int DELTA_G_W = ERR_W + 8;
  localparam int G_SUM_W = DELTA_G_W + 1;
  localparam int AMP_W = X_W + 2;
  localparam int LEVEL_W = AMP_W + G_W;
  localparam int LIMIT_W = 7 + 8 + 7;

  localparam logic signed [B_W-1:0] B_MAX = {1'b0, {(B_W - 1) {1'b1}}};
  localparam logic signed [B_W-1:0] B_MIN = {1'b1, {(B_W - 1) {1'b0}}};

  // Stage markers, index k holds the word whose stage k result is registered
  mark_t mark_r[STAGES];

  // Zone fields
  cond_fields_t next_r;
  cond_fields_t blr_r;
  cond_fields_t asym_r;
  cond_fields_t agc_r;
  cond_fields_t det_r;

  // Datapath registers
  logic signed [SAMPLE_W-1:0] s_r[LANES];
  logic signed [X_W-1:0] x_r[LANES];
  logic signed [X_W-1:0] x2_r[LANES];
  logic signed [X_W-1:0] x3_r[LANES];
  logic [Q_W-1:0] q_r[LANES];
  logic signed [T_W-1:0] t_r[LANES];
  logic signed [X_W-1:0] y_r[LANES];
  logic signed [P_W-1:0] p_r[LANES];
  logic signed [SAMPLE_W-1:0] z_r[LANES];
  logic signed [X_W-1:0] x_nxt[LANES];
  logic [AMP_W-1:0] amp_r;

  // Loop state
  logic signed [B_W-1:0] b_r;
  logic signed [B_W-1:0] b_nxt;
  logic [G_W-1:0] g_r;
  logic [G_W-1:0] g_nxt;
  logic hold_r;
  logic hold_nxt;

  // Erasure detectors
  logic signed [SUM_X_W-1:0] sum_x;
  logic [SUM_X_W-1:0] excursion;
  logic [LEVEL_W-1:0] level;
  logic [LIMIT_W-1:0] limit;
  logic ta_hit;
  logic drop_hit;
  logic ta_hit_r;
  logic drop_hit_r;
  logic ta_busy;
  logic drop_busy;
  logic ta_flag;
  logic drop_flag;
  logic hold_b;
  logic erase_r;

  logic restart_b;
  logic restart_g;
  logic restart_asym;
  logic restart_det;
  cond_fields_t blr_use;
  cond_fields_t asym_use;
  cond_fields_t agc_use;
  cond_fields_t det_use;
  logic signed [B_W-1:0] b_use;
  logic [G_W-1:0] g_use;

  // Capture the row of the next gate
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
    end else if (i_zrow.valid && i_zrow.index == ZROW_IDX_W'(ZROW_COND)) begin
      next_r <= cond_fields(i_zrow.data);
    end
  end

  // Switch each stage's fields when the gate's first word reaches it
  assign restart_b = mark_r[0].start;
  assign restart_asym = mark_r[2].start;
  assign restart_g = mark_r[4].start;
  assign restart_det = mark_r[1].start;
  assign blr_use = restart_b ? next_r : blr_r;
  assign asym_use = restart_asym ? next_r : asym_r;
  assign agc_use = restart_g ? next_r : agc_r;
  assign det_use = restart_det ? next_r : det_r;
  assign b_use = restart_b ? '0 : b_r;
  assign g_use = restart_g ? {2'b00, agc_use.agc_gain0, 6'b0} : g_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blr_r  <= '0;
      asym_r <= '0;
      agc_r  <= '0;
      det_r  <= '0;
    end else begin
      blr_r  <= blr_use;
      asym_r <= asym_use;
      agc_r  <= agc_use;
      det_r  <= det_use;
    end
  end

  // Move the markers along with the words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < STAGES; k++) begin
        mark_r[k] <= '0;
      end
    end else begin
      mark_r[0] <= i_mark;
      for (int k = 1; k < STAGES; k++) begin
        mark_r[k] <= mark_r[k-1];
      end
    end
  end

  // Scale to the sample range
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      s_r[i] <= {i_adc[i], 2'b00};
    end
  end

  // Subtract the baseline
  always_comb begin
    logic signed [B_W:0] rounded;
    rounded = (B_W + 1)'(b_use) + (B_W + 1)'(32);
    for (int i = 0; i < LANES; i++) begin
      x_nxt[i] = X_W'(s_r[i]) - X_W'(rounded >>> B_FRAC);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      x_r[i] <= x_nxt[i];
    end
  end

  // Sum the word amplitude for the drop-out test
  always_ff @(posedge i_clk) begin
    logic [AMP_W-1:0] amplitude;
    amplitude = '0;
    for (int i = 0; i < LANES; i++) begin
      amplitude = amplitude + AMP_W'(x_nxt[i] < 0 ? -(AMP_W'(x_nxt[i])) : AMP_W'(x_nxt[i]));
    end
    amp_r <= amplitude;
  end

  // Test the word against both thresholds
  always_comb begin
    sum_x = '0;
    for (int i = 0; i < LANES; i++) begin
      sum_x = sum_x + SUM_X_W'(x_r[i]);
    end
    excursion = (sum_x < 0) ? SUM_X_W'(-sum_x) : SUM_X_W'(sum_x);
    ta_hit = det_use.ta_en && excursion > {2'b00, det_use.ta_threshold, 3'b000};

    // Weight by the gain three words downstream
    level = LEVEL_W'(amp_r) * LEVEL_W'(g_use);
    limit = LIMIT_W'(LIMIT_W'(det_use.agc_target) * LIMIT_W'(det_use.drop_threshold)) << 7;
    drop_hit = det_use.drop_en && level < LEVEL_W'(limit);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ta_hit_r   <= 1'b0;
      drop_hit_r <= 1'b0;
    end else begin
      ta_hit_r   <= ta_hit;
      drop_hit_r <= drop_hit;
    end
  end

  // Track each kind of event
  mk_cond_event u_ta (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hit  (ta_hit_r),
      .i_count(det_r.ta_count),
      .i_pre  (det_r.erase_pre),
      .i_post (det_r.erase_post),
      .o_busy (ta_busy),
      .o_flag (ta_flag)
  );

  mk_cond_event u_drop (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_hit  (drop_hit_r),
      .i_count(det_r.drop_count),
      .i_pre  (det_r.erase_pre),
      .i_post (det_r.erase_post),
      .o_busy (drop_busy),
      .o_flag (drop_flag)
  );

  // Register the flag with the output word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      erase_r <= 1'b0;
    end else begin
      erase_r <= ta_flag || drop_flag;
    end
  end

  assign hold_b = ta_hit || drop_hit || ta_busy || drop_busy;

  // Step the baseline from the previous word
  always_comb begin
    logic signed [DELTA_B_W-1:0] delta_b;
    logic signed [  DELTA_B_W:0] b_sum;
    delta_b = (DELTA_B_W'(sum_x) <<< B_FRAC) >>> (3 + int'(blr_r.blr_shift));
    b_sum   = (DELTA_B_W + 1)'(b_r) + (DELTA_B_W + 1)'(delta_b);
    if (restart_b) begin
      b_nxt = '0;
    end else if (!blr_r.blr_en || hold_b) begin
      b_nxt = b_r;
    end else if (b_sum > (DELTA_B_W + 1)'(B_MAX)) begin
      b_nxt = B_MAX;
    end else if (b_sum < (DELTA_B_W + 1)'(B_MIN)) begin
      b_nxt = B_MIN;
    end else begin
      b_nxt = B_W'(b_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_r <= '0;
    end else begin
      b_r <= b_nxt;
    end
  end

  // Square and weight for the asymmetry term
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      q_r[i]  <= Q_W'(x_r[i]) * Q_W'(x_r[i]);
      x2_r[i] <= x_r[i];
      t_r[i]  <= T_W'($signed(asym_use.asym)) * T_W'($signed({1'b0, q_r[i]}));
      x3_r[i] <= x2_r[i];
    end
  end

  // Add the asymmetry correction
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [X_W+1:0] sum;
      sum = (X_W + 2)'(x3_r[i]) + (X_W + 2)'((t_r[i] + T_W'(1 << (ASYM_SHIFT - 1))) >>> ASYM_SHIFT);
      if (sum > (X_W + 2)'((1 << (X_W - 1)) - 1)) begin
        y_r[i] <= X_W'((1 << (X_W - 1)) - 1);
      end else if (sum < -(X_W + 2)'(1 << (X_W - 1))) begin
        y_r[i] <= X_W'(-(1 << (X_W - 1)));
      end else begin
        y_r[i] <= X_W'(sum);
      end
    end
  end

  // Apply the gain
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      p_r[i] <= P_W'(y_r[i]) * P_W'($signed({1'b0, g_use}));
    end
  end

  // Round and saturate the output
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [P_W-1:0] scaled;
      scaled = (p_r[i] + P_W'(1 << (G_FRAC - 1))) >>> G_FRAC;
      if (scaled > P_W'(127)) begin
        z_r[i] <= 8'sd127;
      end else if (scaled < -P_W'(128)) begin
        z_r[i] <= -8'sd128;
      end else begin
        z_r[i] <= SAMPLE_W'(scaled);
      end
    end
  end

  // Step the gain from the output word
  always_comb begin
    logic signed [ERR_W-1:0] err;
    logic signed [DELTA_G_W-1:0] delta_g;
    logic signed [G_SUM_W-1:0] g_sum;
    err = '0;
    for (int i = 0; i < LANES; i++) begin
      logic signed [SAMPLE_W:0] wide;
      logic signed [SAMPLE_W:0] magnitude;
      wide = (SAMPLE_W + 1)'(z_r[i]);
      magnitude = (wide < 0) ? -wide : wide;
      err = err + ERR_W'({1'b0, agc_r.agc_target}) - ERR_W'(magnitude);
    end
    delta_g = (DELTA_G_W'(err) <<< 8) >>> agc_r.agc_shift;
    g_sum = G_SUM_W'({1'b0, g_r}) + G_SUM_W'(delta_g);
    hold_nxt = restart_g;
    if (restart_g) begin
      g_nxt = g_use;
    end else if (hold_r || !agc_r.agc_en || erase_r) begin
      g_nxt = g_r;
    end else if (g_sum < 0) begin
      g_nxt = '0;
    end else if (g_sum > G_SUM_W'({G_W{1'b1}})) begin
      g_nxt = '1;
    end else begin
      g_nxt = G_W'(g_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_r <= G_UNITY;
      hold_r <= 1'b0;
    end else begin
      g_r <= g_nxt;
      hold_r <= hold_nxt;
    end
  end

  // Drive the outputs
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      o_x[i] = z_r[i];
    end
  end
  assign o_mark  = mark_r[STAGES-1];

  assign o_erase = {LANES{erase_r}};

  // Keep the set index unused on purpose, rows arrive only for the gate being loaded
  logic unused_set;
  assign unused_set = ^i_zrow.set;

`ifndef SYNTHESIS
  // Check the restart sequence of the gain loop
  a_gain_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_g |=> hold_r && g_r == {2'b00, agc_r.agc_gain0, 6'b0});

  a_gain_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |=> g_r == $past(g_r));

  // Check that the baseline stays inside its range
  a_baseline_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart_b |=> b_r == '0);

  // Check that both loops stand still during an event
  a_baseline_event_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !restart_b && hold_b |=> b_r == $past(
      b_r
  ));

  a_gain_event_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !restart_g && erase_r |=> g_r == $past(
      g_r
  ));
`endif

endmodule
