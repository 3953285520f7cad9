// Detector sub-detector

module mk_det_sub
  import mk_pkg::*;
  import mk_det_pkg::*;
#(
    parameter int SUB = 0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [CNT_W-1:0] i_edge_nxt,

    // Store words of this segment and of its neighbours
    input det_word_t i_word_own,
    input det_word_t i_word_prev,
    input det_word_t i_word_next,

    // LLRs of the last finished segment
    output logic [SEG_BITS-1:0][LLR_W-1:0] o_llr
);

  localparam int STORE_W = STATES * PM_W;
  localparam int LAST_STEP = SEG_BITS - 1;

  // Unit schedule
  localparam int DELAY_FW = FWD_WARM_DELAY;
  localparam int DELAY_F = FWD_DELAY;
  localparam int DELAY_BW = BWD_WARM_DELAY;
  localparam int DELAY_B = BWD_DELAY;

  logic [STEP_W-1:0] step_fw;
  logic [STEP_W-1:0] step_f;
  logic [STEP_W-1:0] step_bw;
  logic [STEP_W-1:0] step_b;
  logic [STEP_W-1:0] read_step_b;
  logic direction_f;
  logic direction_b;

  det_step_t step_data_fw;
  det_step_t step_data_f;
  det_step_t step_data_bw;
  det_step_t step_data_b;

  det_metrics_t alpha_fw;
  det_metrics_t alpha_f_unused;
  det_metrics_t alpha_step_fw_unused;
  det_metrics_t alpha_step_f;
  det_metrics_t beta_bw;
  det_metrics_t beta_b_unused;
  det_metrics_t beta_step_bw_unused;
  det_metrics_t beta_step_b;

  logic [STEP_W-1:0] store_waddr;
  logic [STEP_W-1:0] store_raddr;
  logic [STORE_W-1:0] store_rdata;

  logic [LLR_W-1:0] llr;
  logic [STEP_W-1:0] llr_position;

  // Own copy of the slot counter
  (* keep *) logic [CNT_W-1:0] edge_r;

  always_ff @(posedge i_clk) begin
    edge_r <= i_edge_nxt;
  end

  // Step counters of the four units
  always_comb begin
    step_fw = unit_step(edge_r, DELAY_FW, SUB);
    step_f = unit_step(edge_r, DELAY_F, SUB);
    step_bw = unit_step(edge_r, DELAY_BW, SUB);
    step_b = unit_step(edge_r, DELAY_B, SUB);
    read_step_b = unit_step(edge_r + CNT_W'(1), DELAY_B, SUB);
    direction_f = store_direction(edge_r, step_f, DELAY_F);
    direction_b = store_direction(edge_r + CNT_W'(1), read_step_b, DELAY_B);
  end

  // Feeds
  mk_det_feed #(
      .REVERSE(1'b0)
  ) u_feed_fw (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (unit_step(edge_r + CNT_W'(2), DELAY_FW, SUB) % 8 == 0),
      .i_word     (i_word_prev),
      .i_next_lane(3'(unit_step(edge_r + CNT_W'(1), DELAY_FW, SUB))),
      .o_step     (step_data_fw)
  );

  mk_det_feed #(
      .REVERSE(1'b0)
  ) u_feed_f (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (unit_step(edge_r + CNT_W'(2), DELAY_F, SUB) % 8 == 0),
      .i_word     (i_word_own),
      .i_next_lane(3'(unit_step(edge_r + CNT_W'(1), DELAY_F, SUB))),
      .o_step     (step_data_f)
  );

  mk_det_feed #(
      .REVERSE(1'b1)
  ) u_feed_bw (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (unit_step(edge_r + CNT_W'(2), DELAY_BW, SUB) % 8 == 0),
      .i_word     (i_word_next),
      .i_next_lane(3'(unit_step(edge_r + CNT_W'(1), DELAY_BW, SUB))),
      .o_step     (step_data_bw)
  );

  mk_det_feed #(
      .REVERSE(1'b1)
  ) u_feed_b (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (unit_step(edge_r + CNT_W'(2), DELAY_B, SUB) % 8 == 0),
      .i_word     (i_word_own),
      .i_next_lane(read_step_b[2:0]),
      .o_step     (step_data_b)
  );

  // Forward warm-up and forward units
  mk_det_fwd u_fwd_warm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (step_fw == 0),
      .i_alpha     ('0),
      .i_step      (step_data_fw),
      .o_alpha     (alpha_fw),
      .o_alpha_step(alpha_step_fw_unused)
  );

  mk_det_fwd u_fwd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (step_f == 0),
      .i_alpha     (alpha_fw),
      .i_step      (step_data_f),
      .o_alpha     (alpha_f_unused),
      .o_alpha_step(alpha_step_f)
  );

  // Backward warm-up and backward units
  mk_det_bwd u_bwd_warm (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (step_bw == 0),
      .i_beta     ('0),
      .i_step     (step_data_bw),
      .o_beta     (beta_bw),
      .o_beta_step(beta_step_bw_unused)
  );

  mk_det_bwd u_bwd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (step_b == 0),
      .i_beta     (beta_bw),
      .i_step     (step_data_b),
      .o_beta     (beta_b_unused),
      .o_beta_step(beta_step_b)
  );

  // Alternate the store direction per segment so that the next segment's writes land on the
  // addresses the backward unit has just read.
  always_comb begin
    store_waddr = direction_f ? STEP_W'(LAST_STEP) - step_f : step_f;
    store_raddr = direction_b ? read_step_b : STEP_W'(LAST_STEP) - read_step_b;
  end

  mk_ram_1r1w #(
      .WIDTH(STORE_W),
      .DEPTH(SEG_BITS)
  ) u_alpha_store (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_rst_n),
      .i_waddr(store_waddr),
      .i_wdata(alpha_step_f),
      .i_re   (i_rst_n),
      .i_raddr(store_raddr),
      .o_rdata(store_rdata)
  );

  // LLR tree
  mk_det_llr u_llr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_alpha   (store_rdata),
      .i_gamma   (step_data_b.gamma),
      .i_beta    (beta_step_b),
      .i_apriori (step_data_b.apriori),
      .i_mask    (step_data_b.mask),
      .i_position(STEP_W'(LAST_STEP) - step_b),
      .o_llr     (llr),
      .o_position(llr_position)
  );

  // Collect the segment
  always_ff @(posedge i_clk) begin
    o_llr[llr_position] <= llr;
  end

`ifndef SYNTHESIS
  // Count edges after reset until the slot counter runs freely
  localparam int SETTLE = 8;

  logic [3:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (settle_r != 4'(SETTLE)) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  // Check that the tree fills the segment from its last bit down, one bit per edge
  a_llr_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || settle_r != 4'(SETTLE))
      llr_position == $past(
      llr_position
  ) - 1'b1);
`endif

endmodule
