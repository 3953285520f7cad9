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

  // Branch metrics against levels -1, 0 and +1, registered with their boundary kind
  logic [BM_W-1:0] fall_r;
  logic [BM_W-1:0] flat_r;
  logic [BM_W-1:0] rise_r;
  logic clear_r;
  logic u_valid_r;
  logic v_valid_r;
  logic end_valid_r;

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

  // Take the branch metrics of the boundary
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fall_r      <= '0;
      flat_r      <= '0;
      rise_r      <= '0;
      clear_r     <= 1'b0;
      u_valid_r   <= 1'b0;
      v_valid_r   <= 1'b0;
      end_valid_r <= 1'b0;
    end else begin
      fall_r      <= error_to(i_y, i_level, -2'sd1);
      flat_r      <= error_to(i_y, i_level, 2'sd0);
      rise_r      <= error_to(i_y, i_level, 2'sd1);
      clear_r     <= i_clear;
      u_valid_r   <= i_u_valid;
      v_valid_r   <= i_v_valid;
      end_valid_r <= i_end_valid;
    end
  end

  // Add and compare on the first boundary of a bit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r <= '0;
      from_r <= '0;
    end else if (u_valid_r) begin
      for (int n = 0; n < 2; n++) begin
        logic [METRIC_W-1:0] from_zero;
        logic [METRIC_W-1:0] from_one;
        from_zero = metric_r[0] + METRIC_W'((n == 0) ? rise_r : flat_r);
        from_one  = metric_r[1] + METRIC_W'((n == 0) ? flat_r : fall_r);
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

  // Start from the mark boundary, close each bit on its middle boundary, end on the gap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      metric_r <= '0;
      path_r   <= '0;
      bits_r   <= '0;
    end else if (clear_r) begin
      metric_r[0] <= METRIC_W'((fall_r < flat_r) ? fall_r : flat_r);
      metric_r[1] <= METRIC_W'((rise_r < flat_r) ? rise_r : flat_r);
      path_r <= '0;
      bits_r <= '0;
    end else if (end_valid_r) begin
      metric_r[0] <= metric_r[0] + METRIC_W'(flat_r);
      metric_r[1] <= metric_r[1] + METRIC_W'(fall_r);
    end else if (v_valid_r) begin
      for (int n = 0; n < 2; n++) begin
        metric_r[n] <= cand_r[n] + METRIC_W'((n == 0) ? fall_r : rise_r);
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
      last_r   <= end_valid_r && !clear_r && (int'(bits_r) == CODE_BITS);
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_valid_r |-> int'(bits_r) == CODE_BITS);

  // Exactly 24 bits per field
  a_bit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(bits_r) <= CODE_BITS);
`endif

endmodule
