// Write path definitions

package mk_wpath_pkg;

  import mk_pkg::*;

  // Lead and buffer sizes
  localparam int LEAD = 64;
  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_W = $clog2(FIFO_DEPTH);
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int DROPS_MAX = 255;
  localparam int WORD_BUF_DEPTH = 16;
  localparam int WORD_BUF_W = $clog2(WORD_BUF_DEPTH);

  // Sector positions and counts
  localparam int POS_W = 16;
  localparam int BEAT_W = 10;
  localparam int TX_WORD_W = 10;
  localparam int INFO_COLUMNS = PAYLOAD_BITS / Z_MAX + 1;
  localparam int WORDS_PER_COLUMN = Z_MAX / DATA_W;

  // Sync mark and pad patterns
  localparam int MARK_W = 32;
  localparam int PAD_W = 16;

  // Bit-rate accumulator, three integer and 22 fraction bits
  localparam int RATIO_W = 24;
  localparam int RATIO_FRAC = 22;
  localparam int PHASE_W = 25;
  localparam logic [RATIO_W-1:0] RATIO_MIN = 24'h40_0000;
  localparam logic [RATIO_W-1:0] RATIO_MAX = 24'hA0_0000;

  // Scrambler and CRC
  localparam int LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hD008;
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;

  // Precompensation table
  localparam int PRECOMP_ENTRIES = 16;
  localparam int PRECOMP_IDX_W = 4;

  // Encoder list entry as stored
  typedef struct packed {
    logic               last;
    logic [SHIFT_W-1:0] shift;
    logic [LAYER_W-1:0] layer;
  } enc_entry_t;

  // Sector format fields from rows 2 and 3
  typedef struct packed {
    logic [11:0] pre_len;
    logic [5:0]  sm1_len;
    logic [7:0]  gap_len;
    logic [31:0] sm1_pattern;
    logic [7:0]  pad_len;
    logic [15:0] pad_pattern;
    logic        sm2_en;
    logic [5:0]  sm2_len;
    logic [31:0] sm2_pattern;
  } format_t;

  // Gate waiting for its packet and status
  typedef struct packed {
    logic             refused;
    logic             ended;
    logic             underrun;
    logic             early_end;
    logic [TAG_W-1:0] tag;
  } gate_t;

endpackage
