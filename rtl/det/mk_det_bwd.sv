// Detector backward recursion unit

module mk_det_bwd
  import mk_pkg::*;
  import mk_det_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // First step of a window, taking the start vector
    input logic         i_load,
    input det_metrics_t i_beta,
    input det_step_t    i_step,

    // Metrics after the last step and after the current bit
    output det_metrics_t o_beta,
    output det_metrics_t o_beta_step
);

  det_metrics_t beta_r;
  det_metrics_t beta_in;
  det_metrics_t beta_step;
  det_metrics_t beta_nxt;
  logic unused_fields;

  // The backward units take the LLR fields in the tree, not here
  assign unused_fields = ^{
    i_step.apriori, i_step.mask, i_step.first, i_step.head_known, i_step.head
  };

  // Start a window, then restart at the last bit of a sector
  always_comb begin
    beta_in   = i_load ? i_beta : beta_r;
    beta_step = i_step.last ? '0 : beta_in;
  end

  // Add, compare and select, or hold over a hole
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      beta_nxt[s] = pm_min(
        beta_step[(2*s)%STATES] + PM_W'(i_step.gamma[2*s]),
        beta_step[(2*s+1)%STATES] + PM_W'(i_step.gamma[2*s+1])
      );
    end
  end

  always_ff @(posedge i_clk) begin
    beta_r <= i_step.hole ? beta_in : beta_nxt;
  end

  assign o_beta = beta_r;
  assign o_beta_step = beta_step;

`ifndef SYNTHESIS
  // State s leaves for states 2s and 2s + 1, modulo the state count, on branches 2s and 2s + 1,
  // so every new metric is the smaller of its two departing paths
  logic select_ok;

  always_comb begin
    select_ok = 1'b1;
    for (int s = 0; s < STATES; s++) begin
      for (int bit_value = 0; bit_value < 2; bit_value++) begin
        logic [PM_W-1:0] path;
        path = beta_step[(2*s+bit_value)%STATES] + PM_W'(i_step.gamma[2*s+bit_value]);
        select_ok &= pm_less(beta_nxt[s], path) || (beta_nxt[s] == path);
      end
    end
  end

  a_beta_survivor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_ok);
`endif

endmodule
