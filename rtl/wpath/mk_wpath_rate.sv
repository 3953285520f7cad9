// Write bit-rate accumulator

module mk_wpath_rate
  import mk_pkg::*;
  import mk_wpath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sector start and abort
    input logic               i_start,
    input logic               i_kill,
    input logic [RATIO_W-1:0] i_ratio,
    input logic [  POS_W-1:0] i_length,

    // Bits of one sector cycle
    output logic               o_valid,
    output logic [COUNT_W-1:0] o_count,
    output logic [  POS_W-1:0] o_pos,
    output logic [  POS_W-1:0] o_end,
    output logic               o_last
);

  localparam int CAND_W = PHASE_W + 2;
  localparam logic [CAND_W-1:0] WINDOW = CAND_W'(LANES) << RATIO_FRAC;

  logic                           run_r;
  logic [PHASE_W-1:0]             phase_r;
  logic [PHASE_W-1:0]             phase_nxt;
  logic [  POS_W-1:0]             pos_r;
  logic [  POS_W-1:0]             remain_r;
  logic [    LANES:1][CAND_W-1:0] multiple_r;
  logic [    LANES:1][CAND_W-1:0] candidate;
  logic [  LANES-1:1]             below_end;
  logic [COUNT_W-1:0]             count;
  logic                           last;
  logic                           multiples_exact;

  // Keep the multiples of the ratio for the sector
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      multiple_r[1] <= CAND_W'(i_ratio);
      multiple_r[2] <= CAND_W'(i_ratio) << 1;
      multiple_r[3] <= (CAND_W'(i_ratio) << 1) + CAND_W'(i_ratio);
      multiple_r[4] <= CAND_W'(i_ratio) << 2;
      multiple_r[5] <= (CAND_W'(i_ratio) << 2) + CAND_W'(i_ratio);
      multiple_r[6] <= (CAND_W'(i_ratio) << 2) + (CAND_W'(i_ratio) << 1);
      multiple_r[7] <= (CAND_W'(i_ratio) << 3) - CAND_W'(i_ratio);
      multiple_r[8] <= CAND_W'(i_ratio) << 3;
    end
  end

  // Place every candidate instant of the window at once
  always_comb begin
    for (int k = 1; k <= LANES; k++) begin
      candidate[k] = CAND_W'(phase_r) + multiple_r[k];
    end
    for (int k = 1; k < LANES; k++) begin
      below_end[k] = candidate[k] < WINDOW;
    end
  end

  // Count the instants inside the window
  always_comb begin
    count = COUNT_W'(1);
    for (int k = 1; k < LANES; k++) begin
      count = count + COUNT_W'(below_end[k]);
    end
  end

  // Carry the first instant past the window into the next cycle
  always_comb begin
    phase_nxt = '0;
    for (int k = 1; k <= LANES; k++) begin
      if (int'(count) == k) begin
        phase_nxt = PHASE_W'(candidate[k] - WINDOW);
      end
    end
  end

  assign last = (remain_r <= POS_W'(count));

  // Check the multiples for the assertions below, which synthesis drops
  always_comb begin
    multiples_exact = 1'b1;
    for (int k = 2; k <= LANES; k++) begin
      multiples_exact = multiples_exact && (multiple_r[k] == CAND_W'(k) * multiple_r[1]);
    end
  end

  // Advance the sector position
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (i_kill) begin
      run_r <= 1'b0;
    end else if (i_start) begin
      run_r <= 1'b1;
    end else if (run_r && last) begin
      run_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      phase_r  <= '0;
      pos_r    <= '0;
      remain_r <= i_length;
    end else if (run_r) begin
      phase_r  <= phase_nxt;
      pos_r    <= pos_r + POS_W'(count);
      remain_r <= remain_r - POS_W'(count);
    end
  end

  // Register the cycle's bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_count <= '0;
      o_last  <= 1'b0;
    end else begin
      o_valid <= run_r && !i_kill;
      o_count <= run_r ? count : '0;
      o_last  <= run_r && last;
    end
  end

  always_ff @(posedge i_clk) begin
    o_pos <= pos_r;
    o_end <= pos_r + POS_W'(count);
  end

`ifdef FORMAL
  // Same properties as single expressions for the proof
  always_ff @(posedge i_clk) begin
    if (i_rst_n && run_r) begin
      f_ratio_range :
      assert (multiple_r[1] >= CAND_W'(RATIO_MIN) && multiple_r[1] <= CAND_W'(RATIO_MAX));
      f_phase_below_ratio : assert (CAND_W'(phase_r) < multiple_r[1]);
      f_count_range : assert (count >= COUNT_W'(3) && count <= COUNT_W'(LANES));
      f_multiples : assert (multiples_exact);
    end
  end
`endif

`ifndef SYNTHESIS
  // Ratio range keeps 3 to 8 bits per cycle
  a_ratio_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (i_ratio >= RATIO_MIN && i_ratio <= RATIO_MAX));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r |-> (count >= COUNT_W'(3) && count <= COUNT_W'(LANES)));
  a_phase_below_ratio :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    run_r |-> (CAND_W'(phase_r) < multiple_r[1]));
  a_multiples :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> multiples_exact);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r);
`endif

endmodule
