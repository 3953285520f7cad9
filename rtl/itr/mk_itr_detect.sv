// Short equalizer and Mueller-Muller detector for one reader

module mk_itr_detect
  import mk_pkg::*;
  import mk_itr_pkg::*;
#(
    parameter int COMBINE = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Baud samples of one reader
    input logic [      LANES-1:0][SAMPLE_W-1:0] i_data,
    input logic [OUT_COUNT_W-1:0]               i_count,
    input logic [      LANES-1:0]               i_track,

    // Other reader and weights of the combined stream
    // Left unread unless COMBINE is set
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [   LANES-1:0][SAMPLE_W-1:0] i_other,
    input logic                              i_combine,
    input logic [WEIGHT_W-1:0]               i_weight0,
    input logic [WEIGHT_W-1:0]               i_weight1,
    /* verilator lint_on UNUSEDSIGNAL */

    // Short equalizer and slicer
    input logic signed [7:0] i_tap,
    input logic        [7:0] i_threshold,

    // Terms completed by the window, a cycle after its samples
    output logic signed [ERROR_W-1:0] o_sum
);

  localparam int IN_W = SAMPLE_W + ((COMBINE != 0) ? 1 : 0);
  localparam int Z_W = IN_W + 3;
  localparam int TERM_W = Z_W + 1;
  localparam int WEIGHTED_W = SAMPLE_W + WEIGHT_W + 1;
  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(4);

  logic signed [IN_W-1:0] stream[LANES];
  logic signed [IN_W-1:0] hist_r[2];
  logic [1:0] hist_track_r;
  logic signed [Z_W-1:0] z_r[LANES];
  logic [LANES-1:0] z_track_r;
  logic [OUT_COUNT_W-1:0] z_count_r;
  logic signed [Z_W-1:0] last_z_r;
  logic signed [1:0] last_d_r;
  logic last_track_r;
  logic signed [1:0] decision[LANES];
  logic signed [TERM_W-1:0] term[LANES];

  // Weight both readers into one stream, or pass this reader alone
  if (COMBINE != 0) begin : g_combine
    logic [WEIGHT_W-1:0] weight[2];
    logic signed [WEIGHTED_W-1:0] rounded[LANES];
    assign weight[0] = (i_weight0 > WEIGHT_ONE) ? WEIGHT_ONE : i_weight0;
    assign weight[1] = (i_weight1 > WEIGHT_ONE) ? WEIGHT_ONE : i_weight1;
    always_comb begin
      for (int j = 0; j < LANES; j++) begin
        logic signed [WEIGHTED_W-1:0] weighted;
        weighted = WEIGHTED_W'($signed(i_data[j])) * WEIGHTED_W'($signed({1'b0, weight[0]})) +
            WEIGHTED_W'($signed(i_other[j])) * WEIGHTED_W'($signed({1'b0, weight[1]}));
        rounded[j] = (weighted + WEIGHTED_W'(2)) >>> 2;
        stream[j] = i_combine ? IN_W'(rounded[j]) : IN_W'($signed(i_data[j]));
      end
    end
  end else begin : g_alone
    always_comb begin
      for (int j = 0; j < LANES; j++) begin
        stream[j] = $signed(i_data[j]);
      end
    end
  end

  // Filter with the symmetric short equalizer
  always_ff @(posedge i_clk) begin
    logic signed [IN_W-1:0] ext[LANES+2];
    logic [LANES+1:0] ext_track;
    ext[0] = hist_r[0];
    ext[1] = hist_r[1];
    ext_track[1:0] = hist_track_r;
    for (int j = 0; j < LANES; j++) begin
      ext[j+2] = stream[j];
      ext_track[j+2] = i_track[j] && (OUT_COUNT_W'(j) < i_count);
    end
    for (int i = 0; i < LANES; i++) begin
      logic signed [  IN_W:0] outer;
      logic signed [IN_W+8:0] product;
      outer   = (IN_W + 1)'(ext[i]) + (IN_W + 1)'(ext[i+2]);
      product = (IN_W + 9)'(outer) * (IN_W + 9)'(i_tap);
      z_r[i] <= Z_W'(ext[i+1]) + Z_W'((product + (IN_W + 9)'(32)) >>> 6);
    end

    // Clear the flags in reset, because the inputs of a one-cycle reset
    // still hold the state from before it
    if (!i_rst_n) begin
      z_track_r <= '0;
      z_count_r <= '0;
    end else begin
      for (int i = 0; i < LANES; i++) begin
        z_track_r[i] <= ext_track[i] & ext_track[i+1] & ext_track[i+2];
      end
      z_count_r <= i_count;
    end
  end

  // Keep the last two samples for the next window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_track_r <= '0;
    end else begin
      if (i_count == OUT_COUNT_W'(1)) begin
        hist_r[0] <= hist_r[1];
        hist_r[1] <= stream[0];
        hist_track_r <= {i_track[0], hist_track_r[1]};
      end
      for (int j = 2; j <= LANES; j++) begin
        if (i_count == OUT_COUNT_W'(j)) begin
          hist_r[0] <= stream[j-2];
          hist_r[1] <= stream[j-1];
          hist_track_r <= {i_track[j-1], i_track[j-2]};
        end
      end
    end
  end

  // Slice each lane
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (z_r[i] > $signed({{(Z_W - 8) {1'b0}}, i_threshold})) begin
        decision[i] = 2'sd1;
      end else if (z_r[i] < -$signed({{(Z_W - 8) {1'b0}}, i_threshold})) begin
        decision[i] = -2'sd1;
      end else begin
        decision[i] = 2'sd0;
      end
    end
  end

  // Form each lane's Mueller-Muller term against the lane before it
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [Z_W-1:0] z_prev;
      logic signed [1:0] d_prev;
      logic track_prev;
      z_prev = (i == 0) ? last_z_r : z_r[(i+LANES-1)%LANES];
      d_prev = (i == 0) ? last_d_r : decision[(i+LANES-1)%LANES];
      track_prev = (i == 0) ? last_track_r : z_track_r[(i+LANES-1)%LANES];
      term[i] = TERM_W'(z_r[i]) * TERM_W'(d_prev) - TERM_W'(z_prev) * TERM_W'(decision[i]);
      if (OUT_COUNT_W'(i) >= z_count_r || !z_track_r[i] || !track_prev) begin
        term[i] = '0;
      end
    end
  end

  // Sum the terms
  always_comb begin
    logic signed [ERROR_W-1:0] pair[LANES/2];
    for (int i = 0; i < LANES / 2; i++) begin
      pair[i] = ERROR_W'(term[2*i]) + ERROR_W'(term[2*i+1]);
    end
    o_sum = (pair[0] + pair[1]) + (pair[2] + pair[3]);
  end

  // Keep the last lane for the next window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_track_r <= 1'b0;
    end else begin
      for (int j = 1; j <= LANES; j++) begin
        if (z_count_r == OUT_COUNT_W'(j)) begin
          last_z_r <= z_r[j-1];
          last_d_r <= decision[j-1];
          last_track_r <= z_track_r[j-1];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Fit the rounded weighted sum into the stream without wrapping
  if (COMBINE != 0) begin : g_stream_check
    for (genvar j = 0; j < LANES; j++) begin : g_lane
      a_stream_fits :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !i_combine || WEIGHTED_W'(stream[j]) == g_combine.rounded[j]);
    end
  end
`endif

endmodule
