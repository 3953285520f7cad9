// Servo frame FIFO and stream

module mk_servo_out
  import mk_pkg::*;
  import mk_servo_pkg::*;
#(
    parameter int FRAMES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Finished frame, taken or dropped
    input  logic         i_push,
    input  servo_frame_t i_frame,
    output logic         o_drop,

    // Servo stream
    output logic               o_ss_tvalid,
    input  logic               i_ss_tready,
    output logic [SERVO_W-1:0] o_ss_tdata,
    output logic               o_ss_tlast
);

  localparam int WORD_IDX_W = $clog2(FRAME_WORDS);
  localparam int LEVEL_W = $clog2(FRAMES + 1);

  logic fifo_ready;
  logic fifo_valid;
  logic fifo_pop;
  servo_frame_t head;
  logic [LEVEL_W-1:0] level;

  logic out_valid_r;
  logic [SERVO_W-1:0] out_data_r;
  logic out_last_r;
  logic [WORD_IDX_W-1:0] word_r;
  logic load;
  logic [SERVO_W-1:0] next_word;

  mk_fifo #(
      .WIDTH($bits(servo_frame_t)),
      .DEPTH(FRAMES)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_push),
      .o_ready(fifo_ready),
      .i_data (i_frame),
      .o_valid(fifo_valid),
      .i_ready(fifo_pop),
      .o_data (head),
      .o_level(level)
  );

  // Drop a frame that finds no room
  assign o_drop = i_push && !fifo_ready;

  // Pick the next word of the head frame
  always_comb begin
    case (word_r)
      3'd0: next_word = {12'd0, head.set, head.tag};
      3'd1: next_word = head.stamp;
      3'd2: next_word = {8'd0, head.sector, head.track};
      3'd3: next_word = {head.amp[1], head.amp[0]};
      3'd4: next_word = {head.amp[3], head.amp[2]};
      default: next_word = {head.qpes, head.pes};
    endcase
  end

  // Load the output register when it is empty or taken
  assign load = !out_valid_r || i_ss_tready;
  assign fifo_pop = load && fifo_valid && (word_r == WORD_IDX_W'(FRAME_WORDS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_data_r <= '0;
      out_last_r <= 1'b0;
      word_r <= '0;
    end else if (load) begin
      out_valid_r <= fifo_valid;
      if (fifo_valid) begin
        out_data_r <= next_word;
        out_last_r <= (word_r == WORD_IDX_W'(FRAME_WORDS - 1));
        word_r <= (word_r == WORD_IDX_W'(FRAME_WORDS - 1)) ? '0 : word_r + 1'b1;
      end
    end
  end

  assign o_ss_tvalid = out_valid_r;
  assign o_ss_tdata  = out_data_r;
  assign o_ss_tlast  = out_last_r;

  logic unused_level;
  assign unused_level = ^level;

`ifndef SYNTHESIS
  // Hold the word until it is taken
  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ss_tvalid && !i_ss_tready |=> o_ss_tvalid && $stable(
      o_ss_tdata
  ) && $stable(
      o_ss_tlast
  ));

  // A frame in flight stays at the head until its last word leaves
  a_head_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_r != '0 |-> fifo_valid);

  // Count the words taken, so that tlast marks exactly the sixth word of each frame
  logic [WORD_IDX_W-1:0] taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else if (o_ss_tvalid && i_ss_tready) begin
      taken_r <= o_ss_tlast ? '0 : taken_r + 1'b1;
    end
  end

  a_last_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ss_tvalid |-> o_ss_tlast == (taken_r == WORD_IDX_W'(FRAME_WORDS - 1)));
`endif

endmodule
