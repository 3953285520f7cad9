// Single-port RAM macro model

module mk_fakeram_model #(
    parameter int WORDS  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[WORDS];

  // Leave the output unknown on a cycle without a read
  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
      o_rdata <= 'x;
    end else if (i_ce) begin
      o_rdata <= mem_r[i_addr];
    end else begin
      o_rdata <= 'x;
    end
  end

endmodule
