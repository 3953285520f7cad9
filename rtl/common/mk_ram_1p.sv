// Single-port RAM wrapper

module mk_ram_1p #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Behavioural array, replaced by a macro in synthesis when over 4,096 bits
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end

`ifndef SYNTHESIS
  // Check the address range on every access
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule
