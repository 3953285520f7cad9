// Timing recovery elastic buffer

module mk_elastic #(
    parameter  int WIDTH   = 18,
    parameter  int DEPTH   = 16,
    parameter  int LANES   = 8,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int LEVEL_W = $clog2(DEPTH + 1),
    localparam int COUNT_W = $clog2(LANES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Compacted writes, entries 0 to i_count-1 valid
    input logic [COUNT_W-1:0]            i_count,
    input logic [  LANES-1:0][WIDTH-1:0] i_data,

    // Beats of LANES entries, oldest in lane 0
    output logic                          o_valid,
    output logic [  LANES-1:0][WIDTH-1:0] o_data,
    output logic [LEVEL_W-1:0]            o_level
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [LEVEL_W-1:0] level_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic read;
  logic valid_r;
  logic [LANES-1:0][WIDTH-1:0] data_r;

  // Reject a size the pointers cannot wrap or a beat cannot fit
  if ((DEPTH & (DEPTH - 1)) != 0 || DEPTH < 2 * LANES) begin : g_bad_depth
    $error("mk_elastic: DEPTH must be a power of two of at least 2 * LANES");
  end

  // Read a beat once eight entries are held
  assign read = (level_r >= LEVEL_W'(LANES));

  always_comb begin
    wr_ptr_nxt = wr_ptr_r + PTR_W'(i_count);
    rd_ptr_nxt = read ? rd_ptr_r + PTR_W'(LANES) : rd_ptr_r;
    level_nxt  = level_r + LEVEL_W'(i_count) - (read ? LEVEL_W'(LANES) : '0);
  end

  // Place each written entry after the last
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      if (COUNT_W'(j) < i_count) begin
        mem_r[wr_ptr_r+PTR_W'(j)] <= i_data[j];
      end
    end
  end

  // Register the outgoing beat
  always_ff @(posedge i_clk) begin
    if (read) begin
      for (int j = 0; j < LANES; j++) begin
        data_r[j] <= mem_r[rd_ptr_r+PTR_W'(j)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
      valid_r  <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      level_r  <= level_nxt;
      valid_r  <= read;
    end
  end

  assign o_valid = valid_r;
  assign o_data  = data_r;
  assign o_level = level_r;

`ifdef FORMAL
  // Same properties as single expressions for the proof
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_no_overflow :
      assert ((32'(level_r) + 32'(i_count) - (read ? 32'(LANES) : 32'd0)) <= 32'(DEPTH));
      f_no_underflow : assert (!read || level_r >= LEVEL_W'(LANES));
      f_level_bound : assert (level_r < LEVEL_W'(DEPTH));
      f_pointer_gap : assert (PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(level_r));
    end
  end
`endif

`ifndef SYNTHESIS
  // Writes stay within one beat
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_count <= COUNT_W'(LANES));

  // Never overflow and never read short
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (32'(level_r) + 32'(i_count) - (read ? 32'(LANES) : 32'd0)) <= 32'(DEPTH));
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read |-> level_r >= LEVEL_W'(LANES));

  // Hold the level below the size after every read
  a_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r < LEVEL_W'(DEPTH));

  // Keep the pointers one level apart
  a_pointer_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(level_r));
`endif

endmodule
