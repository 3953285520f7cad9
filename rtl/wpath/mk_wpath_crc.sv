// Payload CRC-32

module mk_wpath_crc
  import mk_pkg::*;
  import mk_wpath_pkg::*;
(
    input logic i_clk,

    input logic              i_init,
    input logic              i_valid,
    input logic [DATA_W-1:0] i_data,

    output logic [CRC_W-1:0] o_crc
);

  localparam int IN_W = CRC_W + DATA_W;

  // Shift one word through the reflected CRC, bit 0 first
  function automatic logic [CRC_W-1:0] crc_serial(logic [CRC_W-1:0] crc, logic [DATA_W-1:0] data);
    for (int i = 0; i < DATA_W; i++) begin
      if (crc[0] ^ data[i]) begin
        crc = (crc >> 1) ^ CRC_POLY;
      end else begin
        crc = crc >> 1;
      end
    end
    return crc;
  endfunction

  // Build the XOR network of one word from unit inputs
  function automatic logic [CRC_W-1:0][IN_W-1:0] crc_matrix();
    logic [CRC_W-1:0][IN_W-1:0] matrix;
    logic [IN_W-1:0] unit;
    logic [CRC_W-1:0] column;
    matrix = '0;
    for (int j = 0; j < IN_W; j++) begin
      unit   = IN_W'(1) << j;
      column = crc_serial(unit[CRC_W-1:0], unit[IN_W-1:CRC_W]);
      for (int i = 0; i < CRC_W; i++) begin
        matrix[i][j] = column[i];
      end
    end
    return matrix;
  endfunction

  localparam logic [CRC_W-1:0][IN_W-1:0] MATRIX = crc_matrix();

  logic [CRC_W-1:0] crc_r;
  logic [CRC_W-1:0] crc_nxt;

  // Apply the network
  always_comb begin
    for (int i = 0; i < CRC_W; i++) begin
      crc_nxt[i] = ^(MATRIX[i] &{i_data, crc_r});
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_init) begin
      crc_r <= '1;
    end else if (i_valid) begin
      crc_r <= crc_nxt;
    end
  end

  assign o_crc = ~crc_r;

`ifndef SYNTHESIS
  a_init_alone :
  assert property (@(posedge i_clk) !(i_init && i_valid));
`endif

endmodule
