// Commit netlist out of reset

`timescale 1ns / 1ps
module mk_commit_x_tb;
  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 64;

  reg i_clk = 1'b0;
  reg i_rst_n = 1'b0;
  reg i_job_valid = 1'b0;
  reg [65:0] i_job = 66'd0;
  reg i_rd_ready = 1'b1;
  reg i_rsp_valid = 1'b0;
  reg [255:0] i_rsp_bits = 256'd0;
  reg [255:0] i_rsp_signs = 256'd0;
  reg i_rs_tready = 1'b1;
  wire o_job_ready;
  wire o_rd_valid;
  wire [7:0] o_rd_word;
  wire o_done;
  wire [3:0] o_done_status;
  wire o_stat_valid;
  wire [63:0] o_stat;
  wire o_rs_tvalid;
  wire [63:0] o_rs_tdata;
  wire o_rs_tuser;
  wire o_rs_tlast;
  integer cycle;
  integer errors = 0;

  mk_commit dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job_valid(i_job_valid),
      .o_job_ready(o_job_ready),
      .i_job(i_job),
      .o_rd_valid(o_rd_valid),
      .i_rd_ready(i_rd_ready),
      .o_rd_word(o_rd_word),
      .i_rsp_valid(i_rsp_valid),
      .i_rsp_bits(i_rsp_bits),
      .i_rsp_signs(i_rsp_signs),
      .o_done(o_done),
      .o_done_status(o_done_status),
      .o_stat_valid(o_stat_valid),
      .o_stat(o_stat),
      .o_rs_tvalid(o_rs_tvalid),
      .i_rs_tready(i_rs_tready),
      .o_rs_tdata(o_rs_tdata),
      .o_rs_tuser(o_rs_tuser),
      .o_rs_tlast(o_rs_tlast)
  );

  always #1 i_clk = ~i_clk;

  // Hold reset from unknown state, then check every control output while idle
  initial begin
    repeat (RESET_CYCLES) @(posedge i_clk);
    i_rst_n <= 1'b1;
    $display("x_check: reset released after %0d cycles", RESET_CYCLES);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge i_clk);
      if (^{o_job_ready, o_rd_valid, o_done, o_stat_valid, o_rs_tvalid, o_rs_tuser, o_rs_tlast}
          === 1'bx) begin
        errors = errors + 1;
        $display("x_check: cycle %0d unknown control output: job_ready %b rd_valid %b done %b %s",
                 cycle, o_job_ready, o_rd_valid, o_done, "");
        $display("x_check: stat_valid %b rs_tvalid %b rs_tuser %b rs_tlast %b", o_stat_valid,
                 o_rs_tvalid, o_rs_tuser, o_rs_tlast);
      end
      if (o_rd_valid === 1'b1 || o_done === 1'b1 || o_stat_valid === 1'b1 || o_rs_tvalid === 1'b1)
      begin
        errors = errors + 1;
        $display("x_check: cycle %0d not idle: rd_valid %b done %b stat_valid %b rs_tvalid %b",
                 cycle, o_rd_valid, o_done, o_stat_valid, o_rs_tvalid);
      end
    end
    $display("x_check: data outputs after reset: rd_word %h done_status %h stat %h rs_tdata %h",
             o_rd_word, o_done_status, o_stat, o_rs_tdata);
    if (errors == 0) $display("x_check: PASS mk_commit, control outputs known for %0d cycles", CHECK_CYCLES);
    else $display("x_check: FAIL mk_commit, %0d errors", errors);
    $finish;
  end
endmodule
