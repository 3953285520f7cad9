// Payload scrambler

module mk_wpath_scrambler
  import mk_pkg::*;
  import mk_wpath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_load,
    input logic [LFSR_W-1:0] i_seed,
    input logic              i_valid,
    input logic [DATA_W-1:0] i_data,

    output logic              o_valid,
    output logic [DATA_W-1:0] o_data
);

  localparam int OUT_W = DATA_W + LFSR_W;

  // Step the LFSR once per payload bit, output first
  function automatic logic [OUT_W-1:0] lfsr_serial(logic [LFSR_W-1:0] state);
    logic [DATA_W-1:0] stream;
    for (int i = 0; i < DATA_W; i++) begin
      stream[i] = state[LFSR_W-1];
      state = {state[LFSR_W-2:0], ^(state & LFSR_TAPS)};
    end
    return {state, stream};
  endfunction

  // Build the key stream and next-state network from unit states
  function automatic logic [OUT_W-1:0][LFSR_W-1:0] lfsr_matrix();
    logic [OUT_W-1:0][LFSR_W-1:0] matrix;
    logic [OUT_W-1:0] column;
    matrix = '0;
    for (int j = 0; j < LFSR_W; j++) begin
      column = lfsr_serial(LFSR_W'(1) << j);
      for (int i = 0; i < OUT_W; i++) begin
        matrix[i][j] = column[i];
      end
    end
    return matrix;
  endfunction

  localparam logic [OUT_W-1:0][LFSR_W-1:0] MATRIX = lfsr_matrix();

  logic [LFSR_W-1:0] state_r;
  logic [ OUT_W-1:0] step;

  always_comb begin
    for (int i = 0; i < OUT_W; i++) begin
      step[i] = ^(MATRIX[i] & state_r);
    end
  end

  // Replace a zero seed, which would lock the LFSR
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      state_r <= (i_seed == '0) ? '1 : i_seed;
    end else if (i_valid) begin
      state_r <= step[OUT_W-1:DATA_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_valid && !i_load;
    end
  end

  always_ff @(posedge i_clk) begin
    o_data <= i_data ^ step[DATA_W-1:0];
  end

`ifndef SYNTHESIS
  a_load_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_valid));
`endif

endmodule
