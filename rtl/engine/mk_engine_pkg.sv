// Decoding engine types

package mk_engine_pkg;

  import mk_pkg::*;

  // Sector shape in beats
  localparam int PAYLOAD_BEATS = PAYLOAD_BITS / LANES;
  localparam int COLUMN_BEATS = Z_MAX / LANES;
  localparam int PASS_BEATS_MAX = PAYLOAD_BEATS + (MB_MAX - 1) * COLUMN_BEATS + 1;
  localparam int BEAT_W = $clog2(PASS_BEATS_MAX + 1);
  localparam int PASS_CNT_W = BEAT_W + 1;
  localparam int CW_POS_W = 17;

  // Pass schedule in cycles after the pass start
  localparam int SRD_LATENCY = 2;
  localparam int FIR_START = 3;
  localparam int DET_RESET = 4;
  localparam int DET_START = 6;
  localparam int DET_LATENCY = 129;
  localparam int COLLECT_START = DET_START + DET_LATENCY;
  localparam int UPDATE_START = COLLECT_START + 1;

  // APP read latency of the decoder and the column prefetch it sets
  localparam int APP_LATENCY = 2;
  localparam int PREFETCH_DATA = DET_START - 1;

  // Extrinsic memory, a ring of columns between prefetch and update
  localparam int EXT_W = 9;
  localparam int EXT_DEPTH = 8;
  localparam int EXT_ADDR_W = 3;

  // Erasure modes
  localparam logic [1:0] ERASE_NORMAL = 2'd0;
  localparam logic [1:0] ERASE_IGNORE = 2'd1;
  localparam logic [1:0] ERASE_WINDOW = 2'd2;

  // Beat within its column, parity columns counted from beat 4,100
  function automatic logic [4:0] column_beat(input logic [PASS_CNT_W-1:0] beat);
    logic [4:0] parity_beat;
    parity_beat = beat[4:0] - 5'(PAYLOAD_BEATS);
    return (beat < PASS_CNT_W'(PAYLOAD_BEATS)) ? beat[4:0] : parity_beat;
  endfunction

  // Transmit-order column count of a beat, 0 to 128 then 129 on for parity
  function automatic logic [COL_W-1:0] column_ordinal(input logic [PASS_CNT_W-1:0] beat);
    logic [PASS_CNT_W-1:0] parity_beat;
    parity_beat = beat - PASS_CNT_W'(PAYLOAD_BEATS);
    if (beat < PASS_CNT_W'(PAYLOAD_BEATS)) return COL_W'(beat >> 5);
    return COL_W'(PAYLOAD_BEATS / COLUMN_BEATS + 1) + COL_W'(parity_beat >> 5);
  endfunction

  // Codeword column of a beat
  function automatic logic [COL_W-1:0] column_of(input logic [PASS_CNT_W-1:0] beat,
                                                 input logic [COL_W-1:0] info_columns);
    logic [PASS_CNT_W-1:0] parity_beat;
    parity_beat = beat - PASS_CNT_W'(PAYLOAD_BEATS);
    if (beat < PASS_CNT_W'(PAYLOAD_BEATS)) return COL_W'(beat >> 5);
    return info_columns + COL_W'(parity_beat >> 5);
  endfunction

  // First beat of a column in transmit order
  function automatic logic is_first_beat(input logic [PASS_CNT_W-1:0] beat,
                                         input logic [BEAT_W-1:0] beats);
    if (beat >= PASS_CNT_W'(beats) - 1'b1) return 1'b0;
    return column_beat(beat) == '0;
  endfunction

  // Last beat of a column in transmit order, the pad beat excluded
  function automatic logic is_last_beat(input logic [PASS_CNT_W-1:0] beat,
                                        input logic [BEAT_W-1:0] beats);
    if (beat >= PASS_CNT_W'(beats) - 1'b1) return 1'b0;
    return column_beat(beat) == '1 || beat == PASS_CNT_W'(PAYLOAD_BEATS - 1);
  endfunction

endpackage
