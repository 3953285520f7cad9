// Slot buffer layout

package mk_slot_pkg;

  import mk_pkg::*;

  localparam int COLUMN_BEATS = Z_MAX / LANES;
  localparam int INFO_BEATS = PAYLOAD_BITS / LANES;
  localparam int FULL_INFO_WORDS = INFO_BEATS / COLUMN_BEATS;
  localparam int INFO_WORDS = FULL_INFO_WORDS + 1;
  localparam int LLR_WORDS = INFO_WORDS + MB_MAX - 1;
  localparam int SAMPLE_WORDS = INFO_BEATS + (MB_MAX - 1) * COLUMN_BEATS + 1;
  localparam int DECODED_WORDS = INFO_WORDS;
  localparam int LLR_WORD_W = Z_MAX * LLR_W;
  localparam int BITS_WORD_W = Z_MAX;
  localparam int BEAT_IDX_W = $clog2(SAMPLE_WORDS + 1);
  localparam int LLR_ADDR_W = $clog2(LLR_WORDS);
  localparam int BITS_ADDR_W = $clog2(DECODED_WORDS);
  localparam int SAMPLE_ADDR_W = $clog2(SAMPLE_WORDS);
  localparam logic signed [LLR_W-1:0] LLR_KNOWN_ZERO = LLR_W'((1 << (LLR_W - 1)) - 1);

  // Sector parameter area
  typedef struct packed {
    logic [15:0]      seed;
    logic [7:0]       iteration_limit;
    logic [2:0]       global_limit;
    logic [SET_W-1:0] set;
    logic [TAG_W-1:0] tag;
  } param_t;

endpackage
