// One-read one-write RAM wrapper

module mk_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // Behavioural array, replaced by a macro in synthesis when over 4,096 bits
  logic [WIDTH-1:0] mem_r[DEPTH];

  // Write port
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  // Read port returns the old word when both ports meet on one address
  always_ff @(posedge i_clk) begin
    if (i_re) begin
      o_rdata <= mem_r[i_raddr];
    end
  end

`ifndef SYNTHESIS
  // Check the address ranges on every access
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH));
`endif

endmodule
