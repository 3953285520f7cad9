// Write test types

package write_tb_pkg;

  // Write path fields of one zone set
  typedef struct {
    logic [23:0] ratio;
    int          pre_len;
    int          sm1_len;
    logic [31:0] sm1_pattern;
    int          gap_len;
    bit          sm2_en;
    int          sm2_len;
    logic [31:0] sm2_pattern;
    int          pad_len;
    logic [15:0] pad_pattern;
    logic [63:0] precomp;
    logic [15:0] seed;
  } zone_cfg_t;

  // Zone sets: fastest rate, slowest rate with SM2, and a middle rate with no pad
  localparam zone_cfg_t ZONE_FAST = '{
      ratio: 24'h4147AE,
      pre_len: 128,
      sm1_len: 16,
      sm1_pattern: 32'h0000_9A3F,
      gap_len: 8,
      sm2_en: 1'b0,
      sm2_len: 0,
      sm2_pattern: 32'h0,
      pad_len: 32,
      pad_pattern: 16'hC3A5,
      precomp: 64'h1234_5678_9ABC_DEF0,
      seed: 16'h1D2C
  };
  localparam zone_cfg_t ZONE_SLOW = '{
      ratio: 24'h99999A,
      pre_len: 200,
      sm1_len: 32,
      sm1_pattern: 32'h5F3A_C691,
      gap_len: 20,
      sm2_en: 1'b1,
      sm2_len: 24,
      sm2_pattern: 32'h00A7_1E4B,
      pad_len: 64,
      pad_pattern: 16'h0FF0,
      precomp: 64'h0F1E_2D3C_4B5A_6978,
      seed: 16'h0000
  };
  localparam zone_cfg_t ZONE_MID = '{
      ratio: 24'h6CCCCD,
      pre_len: 96,
      sm1_len: 20,
      sm1_pattern: 32'h000E_3B59,
      gap_len: 0,
      sm2_en: 1'b1,
      sm2_len: 40,
      sm2_pattern: 32'h9C0F_63D2,
      pad_len: 0,
      pad_pattern: 16'h5A5A,
      precomp: 64'h0,
      seed: 16'hFFFF
  };
  localparam int SET_FAST = 3;
  localparam int SET_SLOW = 9;
  localparam int SET_MID = 5;

  // Packet timing per beat
  typedef enum int {
    PACE_FAST   = 0,
    PACE_RANDOM = 1,
    PACE_EVERY  = 2,
    PACE_DUE    = 3
  } pace_e;

  // Where the write gate falls
  typedef enum int {
    FALL_LATE  = 0,
    FALL_T0    = 1,
    FALL_TLAST = 2
  } fall_e;

  function automatic int header_bits(input zone_cfg_t zone);
    return zone.pre_len + zone.sm1_len + zone.gap_len + (zone.sm2_en ? zone.sm2_len : 0);
  endfunction

  // Seeded splitmix64 generator
  class write_rng;
    logic [63:0] state;

    function new(input logic [63:0] seed);
      state = seed;
    endfunction

    function logic [63:0] next();
      logic [63:0] value;
      state = state + 64'h9e37_79b9_7f4a_7c15;
      value = state;
      value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
      return value ^ (value >> 31);
    endfunction
  endclass

endpackage
