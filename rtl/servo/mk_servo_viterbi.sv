// Servo track and sector detector

module mk_servo_viterbi
  import mk_servo_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Mark boundary, the two boundaries of each bit, and the boundary into the gap
    input logic                     i_clear,
    input logic                     i_u_valid,
    input logic                     i_v_valid,
    input logic                     i_end_valid,
    input logic signed [FILT_W-1:0] i_y,
    input logic        [       9:0] i_level,

    // Decoded numbers, valid from the cycle after o_done
    output logic                   o_done,
    output logic [ TRACK_BITS-1:0] o_track,
    output logic [SECTOR_BITS-1:0] o_sector
);

  localparam int BM_W = FILT_W + 1;

  // Path metrics and survivors per state
  logic [1:0][METRIC_W-1:0] metric_r;
  logic [1:0][CODE_BITS-1:0] path_r;

  // First-boundary results per next state
  logic [1:0][METRIC_W-1:0] cand_r;
  logic [1:0] from_r;

  logic [$clog2(CODE_BITS+1)-1:0] bits_r;
  logic last_r;
  logic last_d_r;
  logic [CODE_BITS-1:0] decided_r;
  logic [TRACK_BITS-1:0] track_r;
  logic [SECTOR_BITS-1:0] sector_r;
  logic done_r;

  // Absolute error against a level of -1, 0 or +1 times the reference
  function automatic logic [BM_W-1:0] error_to(
      input logic signed [FILT_W-1:0] y, input logic [9:0] unit, input logic signed [1:0] level);
    logic signed [BM_W:0] diff;
    diff = (BM_W + 1)'(y) - (BM_W + 1)'(level) * (BM_W + 1)'($signed({1'b0, unit}));
    return (diff < 0) ? BM_W'(-diff) : BM_W'(diff);
  endfunction

  // Add and compare on the first boundary of a bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r <= '0;
      from_r <= '0;
    end else if (i_u_valid) begin
      for (int n = 0; n < 2; n++) begin
        logic [METRIC_W-1:0] from_zero;
        logic [METRIC_W-1:0] from_one;
        from_zero = metric_r[0] + METRIC_W'(error_to(i_y, i_level, 2'((1 - n) - 0)));
        from_one  = metric_r[1] + METRIC_W'(error_to(i_y, i_level, 2'((1 - n) - 1)));
        if (from_zero <= from_one) begin
          cand_r[n] <= from_zero;
          from_r[n] <= 1'b0;
        end else begin
          cand_r[n] <= from_one;
          from_r[n] <= 1'b1;
        end
      end
    end
  end

  // Close the bit on the middle boundary and extend the survivors
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      metric_r <= '0;
      path_r   <= '0;
      bits_r   <= '0;
    end else if (i_clear) begin
      logic [BM_W-1:0] fall;
      logic [BM_W-1:0] flat;
      logic [BM_W-1:0] rise;
      fall = error_to(i_y, i_level, -2'sd1);
      flat = error_to(i_y, i_level, 2'sd0);
      rise = error_to(i_y, i_level, 2'sd1);
      metric_r[0] <= METRIC_W'((fall < flat) ? fall : flat);
      metric_r[1] <= METRIC_W'((rise < flat) ? rise : flat);
      path_r <= '0;
      bits_r <= '0;
    end else if (i_end_valid) begin
      metric_r[0] <= metric_r[0] + METRIC_W'(error_to(i_y, i_level, 2'sd0));
      metric_r[1] <= metric_r[1] + METRIC_W'(error_to(i_y, i_level, -2'sd1));
    end else if (i_v_valid) begin
      for (int n = 0; n < 2; n++) begin
        metric_r[n] <= cand_r[n] + METRIC_W'(error_to(i_y, i_level, 2'(1 - 2 * (1 - n))));
        path_r[n]   <= {path_r[from_r[n]][CODE_BITS-2:0], (n == 0)};
      end
      bits_r <= bits_r + 1'b1;
    end
  end

  // Pick the final state, state 0 on a tie
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= 1'b0;
      last_d_r <= 1'b0;
      decided_r <= '0;
    end else begin
      last_r   <= i_end_valid && !i_clear && (int'(bits_r) == CODE_BITS);
      last_d_r <= last_r;
      if (last_r) begin
        decided_r <= (metric_r[0] <= metric_r[1]) ? path_r[0] : path_r[1];
      end
    end
  end

  // Convert the Gray code
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r   <= 1'b0;
      track_r  <= '0;
      sector_r <= '0;
    end else begin
      logic [TRACK_BITS-1:0] gray;
      logic [TRACK_BITS-1:0] binary;
      gray = decided_r[CODE_BITS-1-:TRACK_BITS];
      binary[TRACK_BITS-1] = gray[TRACK_BITS-1];
      for (int k = TRACK_BITS - 2; k >= 0; k--) begin
        binary[k] = binary[k+1] ^ gray[k];
      end
      done_r <= last_d_r;
      if (last_d_r) begin
        track_r  <= binary;
        sector_r <= decided_r[SECTOR_BITS-1:0];
      end
    end
  end

  assign o_done   = done_r;
  assign o_track  = track_r;
  assign o_sector = sector_r;

`ifndef SYNTHESIS
  // One boundary per cycle
  a_one_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_clear, i_u_valid, i_v_valid, i_end_valid}
  ));

  // The gap boundary follows the last bit
  a_end_after_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_end_valid |-> int'(bits_r) == CODE_BITS);

  // Exactly 24 bits per field
  a_bit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(bits_r) <= CODE_BITS);
`endif

endmodule
