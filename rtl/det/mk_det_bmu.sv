// Detector branch metric unit

module mk_det_bmu
  import mk_pkg::*;
  import mk_det_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Input beat, already qualified by the slot counter
    input logic                              i_valid,
    input logic                              i_start,
    input logic                              i_stop,
    input logic       [LANES-1:0][ EQ_W-1:0] i_y,
    input logic       [LANES-1:0]            i_erase,
    input logic       [LANES-1:0][LLR_W-1:0] i_apriori,
    input det_param_t                        i_param,

    // Branch metric word, one slot per cycle
    output det_word_t o_word
);

  // Register stages 2 to 9 each carry one slot
  localparam int LAST = BMU_DEPTH;
  localparam int WINDOW = LANES + TAPS;

  // Stage 1: input beat and parameters
  logic                                           s1_valid_r;
  logic                                           s1_start_r;
  logic                                           s1_stop_r;
  logic       [ LANES-1:0][   EQ_W-1:0]           s1_y_r;
  logic       [ LANES-1:0]                        s1_erase_r;
  logic       [ LANES-1:0][  LLR_W-1:0]           s1_apriori_r;
  det_param_t                                     param_r;

  // Noise history of the last three valid bits
  logic       [  TAPS-1:0][   EQ_W-1:0]           history_y_r;
  logic       [  TAPS-1:0]                        history_use_r;

  // Stage 2: sample window and target levels
  logic       [WINDOW-1:0][   EQ_W-1:0]           s2_y_r;
  logic       [WINDOW-2:0]                        s2_use_r;
  logic       [ LANES-1:0]                        s2_erase_r;
  logic       [ CONDS-1:0][LEVEL_W-1:0]           level0_r;
  logic       [       7:0][LEVEL_W-1:0]           level_r;
  logic       [       3:0][LEVEL_W-1:0]           level3_r;

  // Slot flags per stage
  det_slot_t                                      flags_r       [2:LAST];

  // Condition fields per stage, packed so that synthesis keeps them in flops
  det_cond_t  [  LAST-1:2][  CONDS-1:0]           cond_r;
  logic       [ LANES-1:0][  CONDS-1:0][BM_W-1:0] metric;

  // Symbol of a bit times a tap
  function automatic logic signed [LEVEL_W-1:0] times_symbol(logic bit_value,
                                                             logic signed [LEVEL_W-1:0] tap);
    return bit_value ? tap : -tap;
  endfunction

  // Target level of three bits, newest in bit 0
  function automatic logic signed [LEVEL_W-1:0] target_level(
      logic [2:0] bits, logic [TARGET_W-1:0] g1, logic [TARGET_W-1:0] g2);
    return times_symbol(bits[0], LEVEL_W'(64)) + times_symbol(bits[1], LEVEL_W'(signed'(g1))) +
        times_symbol(bits[2], LEVEL_W'(signed'(g2)));
  endfunction

  // Stage 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_start_r <= 1'b0;
      s1_stop_r  <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s1_start_r <= i_valid && i_start;
      s1_stop_r  <= i_valid && i_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_y_r <= i_y;
    s1_erase_r <= i_erase;
    s1_apriori_r <= i_apriori;
    if (i_valid && i_start) begin
      param_r <= i_param;
    end
  end

  // Update the history on every valid beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_use_r <= '0;
    end else if (s1_valid_r) begin
      for (int j = 0; j < TAPS; j++) begin
        history_use_r[j] <= !s1_erase_r[LANES-TAPS+j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      history_y_r <= s1_y_r[LANES-1:LANES-TAPS];
    end
  end

  // Stage 2: window, cleared history at a start beat
  always_ff @(posedge i_clk) begin
    s2_y_r <= {s1_y_r, history_y_r};
    s2_use_r <= {~s1_erase_r[LANES-2:0], s1_start_r ? {TAPS{1'b0}} : history_use_r};
    s2_erase_r <= s1_erase_r;
  end

  // Compute the target levels of a new sector
  always_ff @(posedge i_clk) begin
    if (s1_start_r) begin
      for (int i = 0; i < 8; i++) begin
        level_r[i] <= target_level(3'(i), param_r.g1, param_r.g2);
      end
      for (int i = 0; i < 4; i++) begin
        level3_r[i] <= times_symbol(1'(i), LEVEL_W'(64)) +
            times_symbol(1'(i / 2), LEVEL_W'(signed'(param_r.g1)));
      end
      for (int c = 0; c < CONDS; c++) begin
        level0_r[c] <= target_level(3'(c), param_r.g1, param_r.g2) +
            (LEVEL_W'(signed'(param_r.cond[c].bias)) <<< 2);
      end
    end
  end

  // Move the condition fields along with the start beat
  always_ff @(posedge i_clk) begin
    if (s1_start_r) begin
      cond_r[2] <= param_r.cond;
    end
    for (int s = 3; s < LAST; s++) begin
      if (flags_r[s-1].lane[0].first) begin
        cond_r[s] <= cond_r[s-1];
      end
    end
  end

  // Stage 2 flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r[2].valid <= 1'b0;
    end else begin
      flags_r[2].valid <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    flags_r[2].head_known <= param_r.head_known;
    flags_r[2].head <= param_r.head;
    for (int l = 0; l < LANES; l++) begin
      flags_r[2].lane[l].apriori <= s1_apriori_r[l];
      flags_r[2].lane[l].erase <= s1_erase_r[l];
      flags_r[2].lane[l].first <= s1_start_r && (l == 0);
      flags_r[2].lane[l].last <= s1_stop_r && (l == LANES - 1);
      flags_r[2].lane[l].known <= s1_stop_r && param_r.pad_known;
      flags_r[2].lane[l].known_bit <= param_r.pad[l];
    end
  end

  // Carry the flags to the last stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 3; s <= LAST; s++) begin
        flags_r[s].valid <= 1'b0;
      end
    end else begin
      for (int s = 3; s <= LAST; s++) begin
        flags_r[s].valid <= flags_r[s-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 3; s <= LAST; s++) begin
      flags_r[s].head_known <= flags_r[s-1].head_known;
      flags_r[s].head <= flags_r[s-1].head;
      flags_r[s].lane <= flags_r[s-1].lane;
    end
  end

  // Lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    mk_det_bm_lane u_lane (
        .i_clk        (i_clk),
        .i_y          (s2_y_r[l+TAPS:l]),
        .i_use        (s2_use_r[l+TAPS-1:l]),
        .i_erase      (s2_erase_r[l]),
        .i_level0     (level0_r),
        .i_level      (level_r),
        .i_level3     (level3_r),
        .i_taps_cond  (cond_r[3]),
        .i_weight_cond(cond_r[7]),
        .i_offset_cond(cond_r[8]),
        .o_metric     (metric[l])
    );
  end

  // Join the flags and the metrics
  assign o_word.slot   = flags_r[LAST];
  assign o_word.metric = metric;

`ifndef SYNTHESIS
  // An erased bit carries no channel metric
  for (genvar l = 0; l < LANES; l++) begin : g_check
    a_erase_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_word.slot.valid && o_word.slot.lane[l].erase |-> (o_word.metric[l] == '0));
  end

  // A slot is marked first exactly when it carries a start beat, LAST cycles after it entered
  a_first_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word.slot.valid |-> o_word.slot.lane[0].first == $past(
      i_valid && i_start, LAST
  ));
`endif

endmodule
