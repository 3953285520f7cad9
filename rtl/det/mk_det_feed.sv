// Detector step feed

module mk_det_feed
  import mk_pkg::*;
  import mk_det_pkg::*;
#(
    parameter bit REVERSE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Store word, captured when its read returns
    input logic      i_load,
    input det_word_t i_word,

    // Lane of the next step, counted in step order
    input logic [2:0] i_next_lane,

    output det_step_t o_step
);

  localparam int LANE_W = $clog2(LANES);

  det_word_t word_r;
  det_flags_t position;
  logic [CONDS-1:0][BM_W-1:0] metric;
  logic [LANE_W-1:0] lane;
  logic [GAMMA_W-1:0] prior0;
  logic [GAMMA_W-1:0] prior1;

  // Hold the slot for eight steps
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      word_r <= i_word;
    end
  end

  // Pick the lane of the next step
  always_comb begin
    lane = i_next_lane;
    if (REVERSE) begin
      lane = LANE_W'(LANES - 1) - lane;
    end
    position = word_r.slot.lane[lane];
    metric   = word_r.metric[lane];
  end

  // Add the a priori term and the pad penalty per bit value
  always_comb begin
    logic signed [LLR_W-1:0] apriori;
    apriori = signed'(position.apriori);
    prior0  = (apriori < 0) ? GAMMA_W'(-(GAMMA_W'(apriori) <<< 2)) : '0;
    prior1  = (apriori > 0) ? GAMMA_W'(GAMMA_W'(apriori) <<< 2) : '0;
    if (position.known && position.known_bit) begin
      prior0 = prior0 + GAMMA_W'(PENALTY);
    end
    if (position.known && !position.known_bit) begin
      prior1 = prior1 + GAMMA_W'(PENALTY);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONDS; c++) begin
      o_step.gamma[c] <= GAMMA_W'(metric[c]) + ((c % 2 == 1) ? prior1 : prior0);
    end
    o_step.apriori <= position.apriori;
    o_step.mask <= position.erase || position.known;
    o_step.hole <= !word_r.slot.valid;
    o_step.first <= position.first;
    o_step.last <= position.last;
    o_step.head_known <= word_r.slot.head_known;
    o_step.head <= word_r.slot.head;
  end

`ifndef SYNTHESIS
  // Count edges since the last load, from the first load once the slot counter runs freely. The
  // counter stands still for two edges after reset, which can repeat a load.
  localparam int SETTLE = 4;

  logic [2:0] settle_r;
  logic seen_r;
  logic [2:0] since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
      seen_r   <= 1'b0;
      since_r  <= '0;
    end else begin
      if (settle_r != 3'(SETTLE)) begin
        settle_r <= settle_r + 1'b1;
      end
      seen_r  <= seen_r || (i_load && (settle_r == 3'(SETTLE)));
      since_r <= i_load ? '0 : since_r + 1'b1;
    end
  end

  // Check that a word is taken every eight steps and its lanes are then used from lane 0
  a_load_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !seen_r) i_load == (since_r == 3'd7));

  a_lane_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !seen_r)
      (since_r == '0) |-> i_next_lane == '0);
`endif

endmodule
