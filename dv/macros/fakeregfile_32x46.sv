// Register file macro model, 32 words of 46 bits

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  mk_fakeregfile_model #(
      .WORDS(32),
      .WIDTH(46)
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
