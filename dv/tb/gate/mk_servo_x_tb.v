// Servo netlist out of reset

`timescale 1ns / 1ps
module mk_servo_x_tb;
  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 64;

  reg i_clk = 1'b0;
  reg i_rst_n = 1'b0;
  reg [63:0] i_x = 64'd0;
  reg i_start = 1'b0;
  reg i_stop = 1'b0;
  reg [3:0] i_set = 4'd0;
  reg [15:0] i_tag = 16'd0;
  reg [137:0] i_zrow = 138'd0;
  reg i_ss_tready = 1'b1;
  wire o_ss_tvalid;
  wire [31:0] o_ss_tdata;
  wire o_ss_tlast;
  wire [15:0] o_drop_count;
  wire [15:0] o_miss_count;
  wire [15:0] o_trunc_count;
  integer cycle;
  integer errors = 0;

  mk_servo dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_x(i_x),
      .i_start(i_start),
      .i_stop(i_stop),
      .i_set(i_set),
      .i_tag(i_tag),
      .i_zrow(i_zrow),
      .o_ss_tvalid(o_ss_tvalid),
      .i_ss_tready(i_ss_tready),
      .o_ss_tdata(o_ss_tdata),
      .o_ss_tlast(o_ss_tlast),
      .o_drop_count(o_drop_count),
      .o_miss_count(o_miss_count),
      .o_trunc_count(o_trunc_count)
  );

  always #1 i_clk = ~i_clk;

  // Hold reset from unknown state, then check every control output while idle
  initial begin
    repeat (RESET_CYCLES) @(posedge i_clk);
    i_rst_n <= 1'b1;
    $display("x_check: reset released after %0d cycles", RESET_CYCLES);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge i_clk);
      if (^{o_ss_tvalid, o_drop_count, o_miss_count, o_trunc_count} === 1'bx) begin
        errors = errors + 1;
        $display("x_check: cycle %0d unknown control output: tvalid %b drop %h miss %h trunc %h",
                 cycle, o_ss_tvalid, o_drop_count, o_miss_count, o_trunc_count);
      end
      if (o_ss_tvalid === 1'b1 || o_ss_tlast === 1'bx) begin
        errors = errors + 1;
        $display("x_check: cycle %0d stream not idle: tvalid %b tlast %b", cycle, o_ss_tvalid,
                 o_ss_tlast);
      end
    end
    $display("x_check: data output after reset %h", o_ss_tdata);
    if (errors == 0) $display("x_check: PASS mk_servo, control outputs known for %0d cycles", CHECK_CYCLES);
    else $display("x_check: FAIL mk_servo, %0d errors", errors);
    $finish;
  end
endmodule
