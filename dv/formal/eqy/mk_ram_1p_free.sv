// Single-port RAM stand-in for miters

// The read word is left undriven, so the solver picks it freely in every cycle and in each copy.
// The miter compares the port transactions instead, which fix the RAM contents.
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
endmodule
