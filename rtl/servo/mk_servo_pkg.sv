// Servo demodulator definitions

package mk_servo_pkg;

  import mk_pkg::*;

  // Word positions within a gate
  localparam int WORD_W = 11;
  localparam int FIELDS_AT = 24;
  localparam int ACQ_WORDS = 32;
  localparam int BOUNDARY_AFTER = 36;
  localparam int MARK_LEN = 16;
  localparam int TRACK_BITS = 16;
  localparam int SECTOR_BITS = 8;
  localparam int CODE_BITS = TRACK_BITS + SECTOR_BITS;
  localparam int FIELD_WORDS = 2 * CODE_BITS;
  localparam int RESULT_WORDS = 32;

  // Datapath widths
  localparam int PHASES = 8;
  localparam int PHASE_W = 3;
  localparam int FILT_W = 11;
  localparam int ENERGY_W = 16;
  localparam int METRIC_W = 18;
  localparam int PART_W = 18;
  localparam int ACC_W = 27;
  localparam int CORDIC_STEPS = 10;
  localparam int AMP_W = 16;
  localparam int PES_W = 16;
  localparam int BURSTS = 4;
  localparam int OFFSET_W = 10;
  localparam int BURST_LEN_W = 8;
  localparam int FRAME_WORDS = 6;
  localparam int STAMP_W = 32;
  localparam int SERVO_COUNT_W = 16;

  // Burst frequency coefficients, round(127 cos(pi i / 8)) and sine
  localparam logic signed [7:0] DFT_COS[LANES] = '{
      8'sd127,
      8'sd117,
      8'sd90,
      8'sd49,
      8'sd0,
      -8'sd49,
      -8'sd90,
      -8'sd117
  };
  localparam logic signed [7:0] DFT_SIN[LANES] = '{
      8'sd0,
      8'sd49,
      8'sd90,
      8'sd117,
      8'sd127,
      8'sd117,
      8'sd90,
      8'sd49
  };

  // Zone fields of rows 28 and 29
  typedef struct packed {
    logic [15:0] sam_pattern;
    logic [3:0] sam_tol;
    logic [3:0] burst_shift;
    logic [7:0] acq_delay;
    logic [9:0] threshold;
    logic [9:0] level;
    logic [9:0] sam_limit;
    logic [BURSTS-1:0][OFFSET_W-1:0] offset;
    logic [BURST_LEN_W-1:0] burst_len;
  } servo_fields_t;

  // Unpack the servo rows, whose other bits are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic servo_fields_t servo_fields(input logic [1:0][ZROW_W-1:0] rows);
    servo_fields_t fields;
    fields.sam_pattern = rows[0][15:0];
    fields.sam_tol = rows[0][19:16];
    fields.burst_shift = rows[0][23:20];
    fields.acq_delay = rows[0][31:24];
    fields.threshold = rows[0][41:32];
    fields.level = rows[0][57:48];
    fields.sam_limit = rows[0][73:64];
    for (int x = 0; x < BURSTS; x++) begin
      fields.offset[x] = rows[1][16*x+:OFFSET_W];
    end
    fields.burst_len = rows[1][64+:BURST_LEN_W];
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Finished frame on its way to the FIFO
  typedef struct packed {
    logic [PES_W-1:0]             qpes;
    logic [PES_W-1:0]             pes;
    logic [BURSTS-1:0][AMP_W-1:0] amp;
    logic [SECTOR_BITS-1:0]       sector;
    logic [TRACK_BITS-1:0]        track;
    logic [STAMP_W-1:0]           stamp;
    logic [SET_W-1:0]             set;
    logic [TAG_W-1:0]             tag;
  } servo_frame_t;

endpackage
