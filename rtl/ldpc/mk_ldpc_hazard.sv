// Column hazard scoreboard

// Checks run in simulation and in the formal build, which defines SYNTHESIS
`ifndef MK_LDPC_CHECKS
`ifndef SYNTHESIS
`define MK_LDPC_CHECKS
`elsif FORMAL
`define MK_LDPC_CHECKS
`endif
`endif

module mk_ldpc_hazard #(
    parameter  int NB_MAX = 152,
    localparam int COL_W  = $clog2(NB_MAX)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [COL_W-1:0] i_read_column,
    input  logic             i_read,
    input  logic             i_write,
    input  logic             i_write_enable,
    input  logic [COL_W-1:0] i_write_column,
    output logic             o_ready,
    output logic             o_bypass,
    output logic             o_empty
);

  logic [NB_MAX-1:0] pending_r;
  logic [NB_MAX-1:0] pending_nxt;
  logic              writes_read_column;

  // Match the write port against the column to read
  assign writes_read_column = i_write && (i_write_column == i_read_column);
  assign o_ready = !pending_r[i_read_column] || writes_read_column;
  assign o_bypass = writes_read_column && i_write_enable;
  assign o_empty = (pending_r == '0);

  // Set on every read, clear on every write event
  always_comb begin
    pending_nxt = pending_r;
    if (i_write) begin
      pending_nxt[i_write_column] = 1'b0;
    end
    if (i_read) begin
      pending_nxt[i_read_column] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_nxt;
    end
  end

`ifdef MK_LDPC_CHECKS
  // A read goes only to a column that is free or written in this cycle
  a_read_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && !o_ready));
  // A write event clears a pending column
  a_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && !pending_r[i_write_column]));
`endif

endmodule
