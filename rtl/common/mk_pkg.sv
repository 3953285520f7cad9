// Menkent-RDC shared definitions

package mk_pkg;

  // Media and sample formats
  localparam int LANES = 8;
  localparam int ADC_W = 6;
  localparam int SAMPLE_W = 8;
  localparam int EQ_W = 8;
  localparam int LLR_W = 6;

  // Gate fields
  localparam int SETS = 16;
  localparam int SET_W = 4;
  localparam int TAG_W = 16;

  // Host streams
  localparam int DATA_W = 64;
  localparam int SERVO_W = 32;
  localparam int PRECOMP_W = 4;
  localparam int COUNT_W = 4;

  // APB
  localparam int APB_ADDR_W = 16;
  localparam int APB_DATA_W = 32;

  // Sector payload
  localparam int USER_BYTES = 4096;
  localparam int CRC_W = 32;
  localparam int PAYLOAD_BITS = USER_BYTES * 8 + CRC_W;
  localparam int DATA_BEATS = USER_BYTES * 8 / DATA_W;

  // Code limits
  localparam int Z_MAX = 256;
  localparam int NB_MAX = 152;
  localparam int MB_MAX = 24;
  localparam int NNZ_MAX = 768;
  localparam int COL_W = 8;
  localparam int LAYER_W = 5;
  localparam int SHIFT_W = 8;
  localparam int NNZ_W = 10;

  // Zone set rows
  localparam int ZROWS = 32;
  localparam int ZROW_W = 128;
  localparam int ZROW_IDX_W = 5;

  // Row allocation per unit
  localparam int ZROW_ITR = 0;
  localparam int ZROW_COND = 1;
  localparam int ZROW_FRAME = 2;
  localparam int ZROW_MARKS = 3;
  localparam int ZROW_FIR = 4;
  localparam int ZROW_FIR_ROWS = 3;
  localparam int ZROW_TARGET = 7;
  localparam int ZROW_EQ_CTRL = 8;
  localparam int ZROW_DET = 12;
  localparam int ZROW_DET_ROWS = 10;
  localparam int ZROW_DET_CTRL = 22;
  localparam int ZROW_DET_ADAPT = 23;
  localparam int ZROW_BACK = 24;
  localparam int ZROW_WRITE = 26;
  localparam int ZROW_SERVO = 28;

  // Rows that adapt and have a working copy
  localparam logic [ZROWS-1:0] ZROW_ADAPTIVE = 32'h003f_f0f0;

  // One zone row on the load bus
  typedef struct packed {
    logic                  valid;
    logic [SET_W-1:0]      set;
    logic [ZROW_IDX_W-1:0] index;
    logic [ZROW_W-1:0]     data;
  } zrow_t;

  // Record numbers of the largest build, a ring of 2 x 16
  localparam int RECORD_W = 5;

  // Gate marker carried with the first and last sample of a gate. On a beat with a start, stop
  // means that the new gate also ends in the beat, and prior_stop that the previous gate ended in
  // the beat at or before the start.
  typedef struct packed {
    logic                start;
    logic                stop;
    logic                prior_stop;
    logic [SET_W-1:0]    set;
    logic [TAG_W-1:0]    tag;
    logic [RECORD_W-1:0] record;
  } mark_t;

  // Sector status codes
  typedef enum logic [3:0] {
    ST_OK       = 4'd0,
    ST_ITER     = 4'd1,
    ST_DEADLINE = 4'd2,
    ST_CRC      = 4'd3,
    ST_FORCED   = 4'd4,
    ST_NOSYNC   = 4'd5,
    ST_TRUNC    = 4'd6
  } status_e;

  typedef struct packed {
    logic [15:0]      energy;
    logic [15:0]      corrected;
    logic [7:0]       iterations;
    logic [2:0]       global_iterations;
    logic             recovery;
    status_e          status;
    logic [TAG_W-1:0] tag;
  } status_beat_t;

  // Write status flags
  typedef struct packed {
    logic             dropped;
    logic             refused;
    logic             tag_mismatch;
    logic             length_error;
    logic             early_end;
    logic             underrun;
    logic [TAG_W-1:0] tag;
  } write_status_t;

  // Erased codeword bits of one sector, saturating
  localparam int ERASE_COUNT_W = 15;
  localparam int ERASE_SUM_W = 16;

  typedef struct packed {
    logic [ERASE_COUNT_W-1:0] count;
    logic [TAG_W-1:0]         tag;
  } erase_stat_t;

endpackage
