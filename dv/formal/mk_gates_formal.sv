// Gate rule proof harness

module mk_gates_formal
  import mk_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_rd_gate,
    input logic             i_wr_gate,
    input logic             i_sv_gate,
    input logic [SET_W-1:0] i_gate_set,
    input logic [TAG_W-1:0] i_gate_tag,
    input logic             i_code_valid
);

  logic             rd_start;
  logic             rd_stop;
  logic             wr_start;
  logic             wr_stop;
  logic             wr_ignore;
  logic             sv_start;
  logic             sv_stop;
  logic [SET_W-1:0] set;
  logic [TAG_W-1:0] tag;
  logic             edge_now;
  logic             open;
  logic             overlap;
  logic             close;
  logic             refused;
  logic             started_r = 1'b0;
  logic [      6:0] since_start_r;
  logic             any_start;
  logic             code_valid_r;

  // Start from reset
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  mk_gates u_gates (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_gate   (i_rd_gate),
      .i_wr_gate   (i_wr_gate),
      .i_sv_gate   (i_sv_gate),
      .i_gate_set  (i_gate_set),
      .i_gate_tag  (i_gate_tag),
      .i_code_valid(i_code_valid),
      .o_rd_start  (rd_start),
      .o_rd_stop   (rd_stop),
      .o_wr_start  (wr_start),
      .o_wr_stop   (wr_stop),
      .o_wr_ignore (wr_ignore),
      .o_sv_start  (sv_start),
      .o_sv_stop   (sv_stop),
      .o_set       (set),
      .o_tag       (tag),
      .o_edge      (edge_now),
      .o_open      (open),
      .o_overlap   (overlap),
      .o_close     (close),
      .o_refused   (refused)
  );

  // Count cycles since the last start event, saturating at 64
  assign any_start = rd_start || wr_start || sv_start;

  always_ff @(posedge i_clk) begin
    code_valid_r <= i_code_valid;
    if (!i_rst_n) begin
      since_start_r <= 7'd64;
    end else if (any_start) begin
      since_start_r <= 7'd1;
    end else if (since_start_r < 7'd64) begin
      since_start_r <= since_start_r + 1'b1;
    end
  end

  // Starts are 64 cycles apart, and a read or write start needs a valid code
  always_ff @(posedge i_clk) begin
    if (i_rst_n && started_r) begin
      f_start_gap : assert (!any_start || (since_start_r == 7'd64));
      f_start_code : assert (!(rd_start || wr_start) || code_valid_r);
    end
  end

endmodule
