// Elastic buffer proof harness

module mk_elastic_formal (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [3:0] i_count
);

  logic            valid;
  logic [7:0][7:0] data;
  logic [7:0][7:0] sequence_in;
  logic [7:0][7:0] sequence_out;
  logic [4:0]      level;
  logic            started_r = 1'b0;
  logic [7:0]      in_next_r;
  logic [7:0]      out_next_r;

  // Start from reset, then write at most one beat a cycle
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (i_count <= 4'd8);
  end

  // Number the written entries in order
  always_comb begin
    for (int j = 0; j < 8; j++) begin
      sequence_in[j] = in_next_r + 8'(j);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_next_r  <= '0;
      out_next_r <= '0;
    end else begin
      in_next_r <= in_next_r + 8'(i_count);
      if (valid) begin
        out_next_r <= out_next_r + 8'd8;
      end
    end
  end

  // Every beat carries the next eight entries in order
  always_comb begin
    for (int j = 0; j < 8; j++) begin
      sequence_out[j] = out_next_r + 8'(j);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && valid) begin
      f_in_order : assert (data == sequence_out);
    end
  end

  mk_elastic #(
      .WIDTH(8),
      .DEPTH(16),
      .LANES(8)
  ) u_elastic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_count(i_count),
      .i_data (sequence_in),
      .o_valid(valid),
      .o_data (data),
      .o_level(level)
  );

endmodule
