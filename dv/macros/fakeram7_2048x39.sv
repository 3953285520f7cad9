// Single-port RAM macro model, 2048 words of 39 bits

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem_r[2048];

  // Leave the output unknown on a cycle without a read
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem_r[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
