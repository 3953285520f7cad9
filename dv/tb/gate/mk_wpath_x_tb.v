// Write path netlist out of reset

`timescale 1ns / 1ps
module mk_wpath_x_tb;
  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 64;

  reg i_clk = 1'b0;
  reg i_rst_n = 1'b0;
  reg i_start = 1'b0;
  reg i_stop = 1'b0;
  reg i_ignore = 1'b0;
  reg [3:0] i_set = 4'd0;
  reg [15:0] i_tag = 16'd0;
  reg [137:0] i_zrow = 138'd0;
  reg i_enc_we = 1'b0;
  reg [9:0] i_enc_addr = 10'd0;
  reg [16:0] i_enc_entry = 17'd0;
  reg [4:0] i_code_mb = 5'd0;
  reg [7:0] i_code_nb = 8'd0;
  reg [7:0] i_code_x = 8'd0;
  reg [4:0] i_code_m = 5'd0;
  reg i_ws_tvalid = 1'b0;
  reg [63:0] i_ws_tdata = 64'd0;
  reg [15:0] i_ws_tuser = 16'd0;
  reg i_ws_tlast = 1'b0;
  wire o_ws_tready;
  wire o_wr_enable;
  wire [7:0] o_wr_bits;
  wire [3:0] o_wr_count;
  wire [31:0] o_wr_precomp;
  wire o_status_valid;
  wire [21:0] o_status;
  wire o_busy;
  wire o_dropped;
  integer cycle;
  integer errors = 0;

  mk_wpath dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_stop(i_stop),
      .i_ignore(i_ignore),
      .i_set(i_set),
      .i_tag(i_tag),
      .i_zrow(i_zrow),
      .i_enc_we(i_enc_we),
      .i_enc_addr(i_enc_addr),
      .i_enc_entry(i_enc_entry),
      .i_code_mb(i_code_mb),
      .i_code_nb(i_code_nb),
      .i_code_x(i_code_x),
      .i_code_m(i_code_m),
      .i_ws_tvalid(i_ws_tvalid),
      .o_ws_tready(o_ws_tready),
      .i_ws_tdata(i_ws_tdata),
      .i_ws_tuser(i_ws_tuser),
      .i_ws_tlast(i_ws_tlast),
      .o_wr_enable(o_wr_enable),
      .o_wr_bits(o_wr_bits),
      .o_wr_count(o_wr_count),
      .o_wr_precomp(o_wr_precomp),
      .o_status_valid(o_status_valid),
      .o_status(o_status),
      .o_busy(o_busy),
      .o_dropped(o_dropped)
  );

  always #1 i_clk = ~i_clk;

  // Hold reset from unknown state, then check every control output while idle
  initial begin
    repeat (RESET_CYCLES) @(posedge i_clk);
    i_rst_n <= 1'b1;
    $display("x_check: reset released after %0d cycles", RESET_CYCLES);
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge i_clk);
      if (^{o_ws_tready, o_wr_enable, o_wr_count, o_status_valid, o_busy, o_dropped} === 1'bx)
      begin
        errors = errors + 1;
        $display("x_check: cycle %0d unknown control output: ws_tready %b wr_enable %b wr_count %b",
                 cycle, o_ws_tready, o_wr_enable, o_wr_count);
        $display("x_check: status_valid %b busy %b dropped %b", o_status_valid, o_busy, o_dropped);
      end
      if (o_wr_enable === 1'b1 || o_status_valid === 1'b1 || o_busy === 1'b1) begin
        errors = errors + 1;
        $display("x_check: cycle %0d not idle: wr_enable %b status_valid %b busy %b", cycle,
                 o_wr_enable, o_status_valid, o_busy);
      end
    end
    $display("x_check: data outputs after reset: wr_bits %h wr_precomp %h status %h", o_wr_bits,
             o_wr_precomp, o_status);
    if (errors == 0) $display("x_check: PASS mk_wpath, control outputs known for %0d cycles", CHECK_CYCLES);
    else $display("x_check: FAIL mk_wpath, %0d errors", errors);
    $finish;
  end
endmodule
