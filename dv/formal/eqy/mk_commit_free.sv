// Scrambler and CRC stand-ins for the commit miter

// Each output is a register loaded from an undriven net, so the solver picks it freely in every
// cycle. The miter requires both copies to feed their stand-ins equal inputs and then assumes equal
// outputs, which the real modules, whose outputs are registered functions of their past inputs,
// would give. This keeps their XOR networks out of the proof.
module mk_wpath_scrambler
  import mk_pkg::*;
  import mk_wpath_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_load,
    input  logic [LFSR_W-1:0] i_seed,
    input  logic              i_valid,
    input  logic [DATA_W-1:0] i_data,
    output logic              o_valid,
    output logic [DATA_W-1:0] o_data
);

  logic              valid_free;
  logic [DATA_W-1:0] data_free;

  always_ff @(posedge i_clk) begin
    o_valid <= valid_free;
    o_data  <= data_free;
  end

endmodule

module mk_wpath_crc
  import mk_pkg::*;
  import mk_wpath_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_init,
    input  logic              i_valid,
    input  logic [DATA_W-1:0] i_data,
    output logic [ CRC_W-1:0] o_crc
);

  logic [CRC_W-1:0] crc_free;
  logic [CRC_W-1:0] crc_r;

  always_ff @(posedge i_clk) begin
    crc_r <= crc_free;
  end

  assign o_crc = crc_r;

endmodule
