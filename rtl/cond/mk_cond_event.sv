// Erasure event tracker

module mk_cond_event
  import mk_cond_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_hit,
    input logic [EV_COUNT_W-1:0] i_count,
    input logic [  EV_PRE_W-1:0] i_pre,
    input logic [ EV_POST_W-1:0] i_post,

    output logic o_busy,
    output logic o_flag
);

  localparam int RUN_W = 3;
  localparam int LEAD_W = EV_COUNT_W + 1;
  localparam logic [RUN_W-1:0] RUN_MAX = RUN_W'(LOOKAHEAD + 1);

  logic [RUN_W-1:0] run_r;
  logic [RUN_W-1:0] run_nxt;
  logic [EV_POST_W-1:0] tail_r;
  logic [EV_POST_W-1:0] tail_nxt;
  logic window_end;
  logic [LOOKAHEAD-1:0] end_r;
  logic [LOOKAHEAD:0] busy_r;
  logic [LOOKAHEAD:0] ends;
  logic [LEAD_W-1:0] lead;

  // Count consecutive hit words
  always_comb begin
    if (!i_hit) begin
      run_nxt = '0;
    end else if (run_r == RUN_MAX) begin
      run_nxt = RUN_MAX;
    end else begin
      run_nxt = run_r + 1'b1;
    end
  end

  assign window_end = run_nxt > RUN_W'(i_count);

  // Load or run down the trailing count
  always_comb begin
    if (window_end) begin
      tail_nxt = i_post;
    end else if (tail_r != '0) begin
      tail_nxt = tail_r - 1'b1;
    end else begin
      tail_nxt = '0;
    end
  end

  assign o_busy = tail_nxt != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r  <= '0;
      tail_r <= '0;
      end_r  <= '0;
      busy_r <= '0;
    end else begin
      run_r  <= run_nxt;
      tail_r <= tail_nxt;
      end_r  <= {window_end, end_r[LOOKAHEAD-1:1]};
      busy_r <= {busy_r[LOOKAHEAD-1:0], o_busy};
    end
  end

  // Add the lead, which reaches no further than the newest word
  assign lead = LEAD_W'(i_pre) + LEAD_W'(i_count);

  // Flag the word LOOKAHEAD behind the newest one
  always_comb begin
    ends   = {window_end, end_r};
    o_flag = busy_r[LOOKAHEAD];
    for (int j = 0; j <= LOOKAHEAD; j++) begin
      if (LEAD_W'(j) <= lead && ends[j]) begin
        o_flag = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Check the run length bound
  a_run_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r <= RUN_MAX);

  // Check that a window end reloads the trailing count
  a_tail_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_end |=> tail_r == $past(i_post));
`endif

endmodule
