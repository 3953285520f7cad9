// Register file macro model, 128 words of 64 bits

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  mk_fakeregfile_model #(
      .WORDS(128),
      .WIDTH(64)
  ) u_model (
      .i_rclk (rclk),
      .i_ren  (ren_in),
      .i_raddr(raddr_in),
      .o_rdata(rdata_out),
      .i_wclk (wclk),
      .i_wen  (wen_in),
      .i_waddr(waddr_in),
      .i_wdata(wdata_in),
      .i_wmask(wmask_in)
  );

endmodule
