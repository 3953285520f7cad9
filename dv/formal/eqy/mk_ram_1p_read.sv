// Single-port RAM stand-in that keeps its last read for miters

// The read word is a register loaded from an undriven net, so it is free in each copy. The miter
// requires equal writes in both copies and assumes equal read words after equal reads, which is
// what a real RAM with equal contents returns.
module mk_ram_1p #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] rdata_free;
  logic [WIDTH-1:0] rdata_r;
  logic read_r;
  logic [ADDR_W-1:0] raddr_r;

  always_ff @(posedge i_clk) begin
    read_r  <= i_en && !i_we;
    raddr_r <= i_addr;
    rdata_r <= rdata_free;
  end

  assign o_rdata = rdata_r;

endmodule
