// Detector LLR tree

module mk_det_llr
  import mk_pkg::*;
  import mk_det_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Metrics around one bit, sampled at the backward step
    input det_metrics_t                           i_alpha,
    input logic         [ CONDS-1:0][GAMMA_W-1:0] i_gamma,
    input det_metrics_t                           i_beta,
    input logic         [ LLR_W-1:0]              i_apriori,
    input logic                                   i_mask,
    input logic         [STEP_W-1:0]              i_position,

    // Extrinsic LLR and its position, four edges later
    output logic [ LLR_W-1:0] o_llr,
    output logic [STEP_W-1:0] o_position
);

  localparam int HALF = CONDS / 2;
  localparam int GROUPS = HALF / 4;
  localparam int DIFF_W = PM_W + 2;

  // Stage 1: inputs
  det_metrics_t alpha_r;
  det_metrics_t beta_r;
  logic [CONDS-1:0][GAMMA_W-1:0] gamma_r;

  // Stage 2: path sums, split by the bit value
  logic [1:0][HALF-1:0][PM_W-1:0] sum_r;

  // Stages 3 and 4: minimum per bit value
  logic [1:0][GROUPS-1:0][PM_W-1:0] group_r;
  logic [1:0][PM_W-1:0] best_r;

  // Flags along the tree
  logic [LLR_DEPTH-1:0][LLR_W-1:0] apriori_r;
  logic [LLR_DEPTH-1:0] mask_r;
  logic [LLR_DEPTH-1:0][STEP_W-1:0] position_r;

  logic signed [DIFF_W-1:0] difference;
  logic signed [DIFF_W-1:0] rounded;

  always_ff @(posedge i_clk) begin
    alpha_r <= i_alpha;
    beta_r <= i_beta;
    gamma_r <= i_gamma;
    apriori_r <= {apriori_r[LLR_DEPTH-2:0], i_apriori};
    mask_r <= {mask_r[LLR_DEPTH-2:0], i_mask};
    position_r <= {position_r[LLR_DEPTH-2:0], i_position};
  end

  // Sum forward, branch and backward metrics
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONDS; c++) begin
      sum_r[c%2][c/2] <= alpha_r[c/2] + PM_W'(gamma_r[c]) + beta_r[c%STATES];
    end
  end

  // Reduce each half to four, then to one
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int g = 0; g < GROUPS; g++) begin
        group_r[b][g] <= pm_min(pm_min(sum_r[b][4*g], sum_r[b][4*g+1]),
                                pm_min(sum_r[b][4*g+2], sum_r[b][4*g+3]));
      end
      best_r[b] <= pm_min(
          pm_min(group_r[b][0], group_r[b][1]), pm_min(group_r[b][2], group_r[b][3])
      );
    end
  end

  // Take out the own a priori term, round and saturate
  always_comb begin
    difference = DIFF_W'(signed'(best_r[1] - best_r[0])) -
        (DIFF_W'(signed'(apriori_r[LLR_DEPTH-1])) <<< 2);
    rounded = (difference + DIFF_W'(2)) >>> 2;
    if (mask_r[LLR_DEPTH-1]) begin
      o_llr = '0;
    end else if (rounded > DIFF_W'(LLR_MAX)) begin
      o_llr = LLR_W'(LLR_MAX);
    end else if (rounded < -DIFF_W'(LLR_MAX)) begin
      o_llr = -LLR_W'(LLR_MAX);
    end else begin
      o_llr = LLR_W'(rounded);
    end
  end

  assign o_position = position_r[LLR_DEPTH-1];

`ifndef SYNTHESIS
  // Check that each bit value's result is the least of its path sums two edges earlier. The
  // modulo compares order the sums only once the metrics have come from a clean window, so the
  // check starts a detector latency after reset, as the spread checks do.
  localparam int SETTLE_W = $clog2(LATENCY) + 1;

  logic [SETTLE_W-1:0] settle_r;
  logic [1:0][HALF-1:0][PM_W-1:0] sum_d1_r;
  logic [1:0][HALF-1:0][PM_W-1:0] sum_past;
  logic tree_ok;

  always_ff @(posedge i_clk) begin
    sum_d1_r <= sum_r;
    sum_past <= sum_d1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (settle_r != SETTLE_W'(LATENCY)) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  always_comb begin
    tree_ok = 1'b1;
    for (int b = 0; b < 2; b++) begin
      logic found;
      found = 1'b0;
      for (int k = 0; k < HALF; k++) begin
        tree_ok &= !pm_less(sum_past[b][k], best_r[b]);
        found |= (sum_past[b][k] == best_r[b]);
      end
      tree_ok &= found;
    end
  end

  a_tree_minimum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || (settle_r != SETTLE_W'(LATENCY))) tree_ok);
`endif

endmodule
