// Single-port RAM macro model, 512 words of 8 bits

module fakeram_512x8 (
    input  logic       clk,
    input  logic       ce_in,
    input  logic       we_in,
    input  logic [8:0] addr_in,
    input  logic [7:0] wd_in,
    output logic [7:0] rd_out
);

  mk_fakeram_model #(
      .WORDS(512),
      .WIDTH(8)
  ) u_model (
      .i_clk  (clk),
      .i_ce   (ce_in),
      .i_we   (we_in),
      .i_addr (addr_in),
      .i_wdata(wd_in),
      .o_rdata(rd_out)
  );

endmodule
