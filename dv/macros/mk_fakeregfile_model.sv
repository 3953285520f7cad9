// Register file macro model

module mk_fakeregfile_model #(
    parameter int WORDS  = 64,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(WORDS)
) (
    input  logic              i_rclk,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_wclk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask
);

  logic [WIDTH-1:0] mem_r[WORDS];

  // Write the masked bits
  always_ff @(posedge i_wclk) begin
    if (i_wen) begin
      mem_r[i_waddr] <= (i_wdata & i_wmask) | (mem_r[i_waddr] & ~i_wmask);
    end
  end

  // Read the old word, and leave the output unknown on a cycle without a read
  always_ff @(posedge i_rclk) begin
    if (i_ren) begin
      o_rdata <= mem_r[i_raddr];
    end else begin
      o_rdata <= 'x;
    end
  end

endmodule
