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

  // Parameter area of one buffer, eight words of 256 bits from the least significant end
  localparam int AREA_WORDS = 8;
  localparam int AREA_WORD_W = 256;
  localparam int AREA_ADDR_W = 3;
  localparam int AREA_READERS = 2;
  localparam int AREA_TAPS = 16;
  localparam int AREA_TAP_W = 12;

  typedef struct packed {
    mk_det_pkg::det_cond_t [mk_det_pkg::CONDS-1:0] cond;
    logic [127:0] reserved_taps;
    logic [AREA_READERS-1:0][AREA_TAPS-1:0][AREA_TAP_W-1:0] taps;
    logic [127:0] reserved_high;
    logic [7:0] pad;
    logic [3:0] head;
    logic [1:0] reserved_head;
    logic pad_known;
    logic head_known;
    logic [7:0] g2;
    logic [7:0] g1;
    logic [15:0] erase_length;
    logic [15:0] erase_start;
    logic [13:0] reserved_erase;
    logic [1:0] erase_mode;
    logic [TAG_W-1:0] tag;
    logic [SET_W-1:0] set;
    logic reserved_limit;
    logic [2:0] global_limit;
    logic [7:0] iteration_limit;
    logic [15:0] seed;
  } area_t;

  // Head and pad fields of a sector, queued from its stop beat at framing to its area write
  typedef struct packed {
    logic head_known;
    logic pad_known;
    logic [mk_det_pkg::STATE_W-1:0] head;
    logic [mk_pkg::LANES-1:0] pad;
  } capture_t;

endpackage
