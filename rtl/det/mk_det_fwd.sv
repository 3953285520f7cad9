// Detector forward recursion unit

module mk_det_fwd
  import mk_pkg::*;
  import mk_det_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // First step of a window, taking the start vector
    input logic         i_load,
    input det_metrics_t i_alpha,
    input det_step_t    i_step,

    // Metrics after the last step and before the current one
    output det_metrics_t o_alpha,
    output det_metrics_t o_alpha_step
);

  det_metrics_t alpha_r;
  det_metrics_t alpha_in;
  det_metrics_t alpha_step;
  det_metrics_t alpha_nxt;
  logic unused_fields;

  // The forward units take no LLR fields
  assign unused_fields = ^{i_step.apriori, i_step.mask, i_step.last};

  // Start a window, then restart at codeword bit 0
  always_comb begin
    alpha_in   = i_load ? i_alpha : alpha_r;
    alpha_step = alpha_in;
    if (i_step.first) begin
      for (int s = 0; s < STATES; s++) begin
        alpha_step[s] = (i_step.head_known && (STATE_W'(s) != i_step.head)) ? PM_W'(PENALTY) : '0;
      end
    end
  end

  // Add, compare and select, or hold over a hole
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      alpha_nxt[s] = pm_min(
        alpha_step[s/2] + PM_W'(i_step.gamma[s]),
        alpha_step[s/2+STATES/2] + PM_W'(i_step.gamma[s+STATES])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    alpha_r <= i_step.hole ? alpha_in : alpha_nxt;
  end

  assign o_alpha = alpha_r;
  assign o_alpha_step = alpha_step;

`ifndef SYNTHESIS
  // State s is entered from states s/2 and s/2 + STATES/2 on the branches of bit value s % 2, so
  // every new metric is the smaller of its two arriving paths
  logic select_ok;

  always_comb begin
    select_ok = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      for (int older = 0; older < 2; older++) begin
        logic [PM_W-1:0] path;
        path = alpha_step[(s>>1)+older*(STATES/2)] + PM_W'(i_step.gamma[s+older*STATES]);
        select_ok &= pm_less(alpha_nxt[s], path) || (alpha_nxt[s] == path);
      end
    end
  end

  a_alpha_survivor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_ok);
`endif

endmodule
