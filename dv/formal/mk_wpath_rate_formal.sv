// Write bit-rate proof harness

module mk_wpath_rate_formal
  import mk_pkg::*;
  import mk_wpath_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_start,
    input logic               i_kill,
    input logic [RATIO_W-1:0] i_ratio,
    input logic [  POS_W-1:0] i_length
);

  logic               valid;
  logic [COUNT_W-1:0] count;
  logic [  POS_W-1:0] pos;
  logic [  POS_W-1:0] stop;
  logic               last;
  logic               started_r = 1'b0;

  // Start from reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Start only when idle, with a clamped ratio
  always_comb begin
    if (i_rst_n && i_start) begin
      assume (!u_rate.run_r);
      assume (i_ratio >= RATIO_MIN && i_ratio <= RATIO_MAX);
    end
  end

  mk_wpath_rate u_rate (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (i_start),
      .i_kill  (i_kill),
      .i_ratio (i_ratio),
      .i_length(i_length),
      .o_valid (valid),
      .o_count (count),
      .o_pos   (pos),
      .o_end   (stop),
      .o_last  (last)
  );

endmodule
