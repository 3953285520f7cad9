// Synchronous FIFO

module mk_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 8,
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write side
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,

    // Read side
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,

    output logic [LEVEL_W-1:0] o_level
);

  // Storage is flip-flops, so keep DEPTH x WIDTH small
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic push;
  logic pop;

  assign o_ready = (level_r != LEVEL_W'(DEPTH));
  assign o_valid = (level_r != '0);
  assign o_data = mem_r[rd_ptr_r];
  assign o_level = level_r;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;

  // Advance pointers and level
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    level_nxt  = level_r;
    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push && !pop) begin
      level_nxt = level_r + 1'b1;
    end else if (pop && !push) begin
      level_nxt = level_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      level_r  <= level_nxt;
    end
  end

  // Store entry
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

`ifndef SYNTHESIS
  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(level_r) <= DEPTH);
  a_level_tracks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((level_r == LEVEL_W'(DEPTH)) ? 0 : int'(level_r)) ==
      ((wr_ptr_r >= rd_ptr_r) ? int'(wr_ptr_r) - int'(rd_ptr_r)
                              : int'(wr_ptr_r) + DEPTH - int'(rd_ptr_r)));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
