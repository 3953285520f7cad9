// Write precompensation codes

module mk_wpath_precomp
  import mk_pkg::*;
  import mk_wpath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                      i_setup,
    input logic                                      i_kill,
    input logic [PRECOMP_ENTRIES-1:0][PRECOMP_W-1:0] i_table,

    // Sector bits in order
    input logic               i_valid,
    input logic [COUNT_W-1:0] i_count,
    input logic [  LANES-1:0] i_bits,
    input logic               i_last,

    // Writer driver
    output logic                              o_wr_enable,
    output logic [  LANES-1:0]                o_wr_bits,
    output logic [COUNT_W-1:0]                o_wr_count,
    output logic [  LANES-1:0][PRECOMP_W-1:0] o_wr_precomp,
    output logic                              o_end
);

  localparam int HISTORY = PRECOMP_IDX_W - 1;

  logic [PRECOMP_ENTRIES-1:0][PRECOMP_W-1:0] table_r;
  logic [        HISTORY-1:0]                history_r;
  logic [  LANES+HISTORY-1:0]                stream;
  logic [          LANES-1:0]                lane_on;

  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      table_r <= i_table;
    end
  end

  // Oldest history bit first, then the cycle's bits
  assign stream = {i_bits, history_r};

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_on[j] = i_valid && (j < int'(i_count));
    end
  end

  // Keep the last three bits written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_setup) begin
      history_r <= '0;
    end else if (i_valid) begin
      history_r <= stream[int'(i_count)+:HISTORY];
    end
  end

  // Look up each lane's pattern
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      o_wr_enable  <= 1'b0;
      o_wr_count   <= '0;
      o_wr_bits    <= '0;
      o_wr_precomp <= '0;
      o_end        <= 1'b0;
    end else begin
      o_wr_enable <= i_valid;
      o_wr_count  <= i_valid ? i_count : '0;
      o_end       <= i_valid && i_last;
      for (int j = 0; j < LANES; j++) begin
        o_wr_bits[j] <= lane_on[j] && i_bits[j];
        o_wr_precomp[j] <= lane_on[j] ? table_r[{stream[j], stream[j+1], stream[j+2], stream[j+3]}] : '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_count >= COUNT_W'(3) && i_count <= COUNT_W'(LANES)));
  a_enable_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_enable == (o_wr_count != '0));
`endif

endmodule
