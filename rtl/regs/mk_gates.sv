// Gate edge rules

module mk_gates
  import mk_pkg::*;
  import mk_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Gate levels and fields from the controller
    input logic             i_rd_gate,
    input logic             i_wr_gate,
    input logic             i_sv_gate,
    input logic [SET_W-1:0] i_gate_set,
    input logic [TAG_W-1:0] i_gate_tag,

    // Loaded code state
    input logic i_code_valid,

    // Gate events, one cycle after the edge
    output logic             o_rd_start,
    output logic             o_rd_stop,
    output logic             o_wr_start,
    output logic             o_wr_stop,
    output logic             o_wr_ignore,
    output logic             o_sv_start,
    output logic             o_sv_stop,
    output logic [SET_W-1:0] o_set,
    output logic [TAG_W-1:0] o_tag,

    // Read or write gate accepted now or still open, for the code loader
    output logic o_edge,
    output logic o_open,

    // Rule violations, one cycle pulses
    output logic o_overlap,
    output logic o_close,
    output logic o_refused
);

  localparam int GAP_W = $clog2(GATE_GAP + 1);

  logic [GATES-1:0] level;
  logic [GATES-1:0] prev_r;
  logic [GATES-1:0] active_r;
  logic [GATES-1:0] active_nxt;
  logic [GATES-1:0] rise;
  logic [GATES-1:0] overlap;
  logic [GATES-1:0] close;
  logic [GATES-1:0] refuse;
  logic [GATES-1:0] accept;
  logic [GATES-1:0] stop;
  logic [GAP_W-1:0] since_r;
  logic [GAP_W-1:0] since_nxt;
  logic             run_r;
  logic [GATES-1:0] start_r;
  logic [GATES-1:0] stop_r;
  logic             ignore_r;
  logic [SET_W-1:0] set_r;
  logic [TAG_W-1:0] tag_r;
  logic             overlap_r;
  logic             close_r;
  logic             refused_r;

  assign level[GATE_RD] = i_rd_gate;
  assign level[GATE_WR] = i_wr_gate;
  assign level[GATE_SV] = i_sv_gate;

  // Classify rising edges
  always_comb begin
    for (int g = 0; g < GATES; g++) begin
      rise[g] = run_r && level[g] && !prev_r[g];
      overlap[g] = rise[g] && ((level & ~(GATES'(1) << g)) != '0);
      close[g] = rise[g] && !overlap[g] && (since_r < GAP_W'(GATE_GAP));
      refuse[g] = rise[g] && !overlap[g] && !close[g] && (g != int'(GATE_SV)) && !i_code_valid;
      accept[g] = rise[g] && !overlap[g] && !close[g] && !refuse[g];
      stop[g] = active_r[g] && !level[g];
    end
  end

  // Track accepted gates and the cycles since the last edge
  always_comb begin
    active_nxt = (active_r & level) | accept;
    since_nxt  = since_r;
    if (accept != '0) begin
      since_nxt = GAP_W'(1);
    end else if (since_r < GAP_W'(GATE_GAP)) begin
      since_nxt = since_r + 1'b1;
    end
  end

  // Hold gates low until the cycle after reset has ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      prev_r <= '0;
      active_r <= '0;
      since_r <= GAP_W'(GATE_GAP);
    end else begin
      run_r <= 1'b1;
      prev_r <= run_r ? level : '0;
      active_r <= active_nxt;
      since_r <= since_nxt;
    end
  end

  // Register events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= '0;
      stop_r <= '0;
      ignore_r <= 1'b0;
      overlap_r <= 1'b0;
      close_r <= 1'b0;
      refused_r <= 1'b0;
    end else begin
      start_r <= accept;
      stop_r <= stop;
      ignore_r <= rise[GATE_WR] && !accept[GATE_WR];
      overlap_r <= (overlap != '0);
      close_r <= (close != '0);
      refused_r <= (refuse != '0);
    end
  end

  // Sample set and tag at an edge that produces an event
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r <= '0;
      tag_r <= '0;
    end else if ((accept != '0) || rise[GATE_WR]) begin
      set_r <= i_gate_set;
      tag_r <= i_gate_tag;
    end
  end

  assign o_rd_start = start_r[GATE_RD];
  assign o_wr_start = start_r[GATE_WR];
  assign o_sv_start = start_r[GATE_SV];
  assign o_rd_stop = stop_r[GATE_RD];
  assign o_wr_stop = stop_r[GATE_WR];
  assign o_sv_stop = stop_r[GATE_SV];
  assign o_wr_ignore = ignore_r;
  assign o_set = set_r;
  assign o_tag = tag_r;
  assign o_edge = accept[GATE_RD] || accept[GATE_WR];
  assign o_open = active_r[GATE_RD] || active_r[GATE_WR];
  assign o_overlap = overlap_r;
  assign o_close = close_r;
  assign o_refused = refused_r;

`ifdef FORMAL
  // Same properties as single expressions for the proof
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_one_active : assert ((active_r & (active_r - 1'b1)) == '0);
      f_one_event : assert (({start_r, ignore_r} & ({start_r, ignore_r} - 1'b1)) == '0);
      f_stop_after_start : assert ((stop & ~active_r) == '0);
    end
  end
`endif

`ifndef SYNTHESIS
  // At most one gate is accepted and open
  a_one_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(active_r));

  // Events never share a cycle, so set and tag are unambiguous
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({start_r, ignore_r}));

  // Accepted edges are at least the close gap apart
  a_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (start_r != '0) |=> (start_r == '0) [* GATE_GAP - 1]);

  // A stop always follows its own start
  a_stop_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (stop != '0) |-> ((stop & ~active_r) == '0));

  // A gate high in the first cycle after reset rises in that cycle
  a_rise_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r && !$past(
      run_r
  ) |-> rise == level);
`endif

endmodule
