// Pipelined circulant rotator

module mk_ldpc_rotate #(
    parameter int Z = 256,
    parameter int WIDTH = 8,
    parameter bit RIGHT = 1'b0,
    localparam int SHIFT_W = $clog2(Z),
    localparam int LOW_W = SHIFT_W / 2
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [Z*WIDTH-1:0] i_data,
    input  logic [SHIFT_W-1:0] i_shift,
    output logic [Z*WIDTH-1:0] o_data
);

  // Rotate by a constant number of lanes
  function automatic logic [Z*WIDTH-1:0] rotate(input logic [Z*WIDTH-1:0] data, input int lanes);
    logic [2*Z*WIDTH-1:0] twice;
    twice = {data, data};
    if (RIGHT) begin
      return twice[(Z-lanes)*WIDTH+:Z*WIDTH];
    end
    return twice[lanes*WIDTH+:Z*WIDTH];
  endfunction

  logic [Z*WIDTH-1:0] coarse;
  logic [Z*WIDTH-1:0] fine;
  logic [Z*WIDTH-1:0] coarse_r;
  logic [  LOW_W-1:0] low_r;

  // Rotate by the upper shift bits
  always_comb begin
    coarse = i_data;
    for (int b = LOW_W; b < SHIFT_W; b++) begin
      if (i_shift[b]) begin
        coarse = rotate(coarse, 1 << b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    coarse_r <= coarse;
    low_r <= i_shift[LOW_W-1:0];
  end

  // Rotate by the lower shift bits
  always_comb begin
    fine = coarse_r;
    for (int b = 0; b < LOW_W; b++) begin
      if (low_r[b]) begin
        fine = rotate(fine, 1 << b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_data <= fine;
  end

`ifndef SYNTHESIS
  // Rotate in one step, lane by lane
  function automatic logic [Z*WIDTH-1:0] rotate_lanes(input logic [Z*WIDTH-1:0] data,
                                                      input logic [SHIFT_W-1:0] shift);
    logic [Z*WIDTH-1:0] result;
    for (int i = 0; i < Z; i++) begin
      int source;
      source = RIGHT ? (i + Z - int'(shift)) % Z : (i + int'(shift)) % Z;
      result[i*WIDTH+:WIDTH] = data[source*WIDTH+:WIDTH];
    end
    return result;
  endfunction

  // Check every output against the input two edges earlier, once two edges after reset have
  // filled the stages
  logic [1:0] settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
    end else if (settle_r != 2'd2) begin
      settle_r <= settle_r + 1'b1;
    end
  end

  a_rotation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || (settle_r != 2'd2))
      o_data == rotate_lanes(
      $past(i_data, 2), $past(i_shift, 2)
  ));
`endif

endmodule
