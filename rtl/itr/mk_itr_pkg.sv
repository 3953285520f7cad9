// Timing recovery types

package mk_itr_pkg;

  import mk_pkg::*;

  // Fixed-point formats of the NCO
  localparam int FRAC_W = 22;
  localparam int RATIO_W = 24;
  localparam int FREQ_W = 24;
  localparam int MU_W = 26;
  localparam int LOOP_PHASE_W = MU_W + 1;
  localparam int OFFSET_W = LOOP_PHASE_W + 1;
  localparam int POS_W = 28;
  localparam int BIT_W = 16;
  localparam int OUT_COUNT_W = 4;

  // Interpolator formats
  localparam int PHASE_W = 5;
  localparam int READER_DELAY_W = 8;
  localparam int READER_DELAY_FRAC_W = 5;
  localparam int WINDOW = 3 * LANES;

  // Estimator and short path formats
  localparam int PRE_FREQ_W = 24;
  localparam int ANGLE_W = 18;
  localparam int ACC_W = 24;
  localparam int ERROR_W = 16;
  localparam int GAIN_W = 5;
  localparam int GAIN_FRAC_W = 2;
  localparam int ACQ_LEN_W = 8;
  localparam int ACQ_UNIT_W = 3;
  localparam int WEIGHT_W = 3;

  // Depth of the delay line between the estimator and the NCO
  localparam int LINE_DEPTH = 32;

  // Zone row 0 fields
  typedef struct packed {
    logic [5:0]                       reserved;
    logic [WEIGHT_W-1:0]              weight1;
    logic [WEIGHT_W-1:0]              weight0;
    logic [ACQ_LEN_W-1:0]             acq_len;
    logic [GAIN_FRAC_W-1:0]           ki_acq_frac;
    logic [GAIN_FRAC_W-1:0]           kp_acq_frac;
    logic [GAIN_W-1:0]                ki_acq;
    logic [GAIN_W-1:0]                kp_acq;
    logic                             both_readers;
    logic [GAIN_FRAC_W-1:0]           ki_frac;
    logic [GAIN_FRAC_W-1:0]           kp_frac;
    logic signed [READER_DELAY_W-1:0] reader_delay;
    logic [7:0]                       threshold;
    logic signed [7:0]                tap;
    logic [6:0]                       handover;
    logic [GAIN_W-1:0]                ki;
    logic [GAIN_W-1:0]                kp;
    logic [PRE_FREQ_W-1:0]            pre_freq;
    logic [RATIO_W-1:0]               ratio;
  } itr_zone_t;

  // One raw word through the delay line
  typedef struct packed {
    logic                           start;
    logic                           stop;
    logic [LANES-1:0][SAMPLE_W-1:0] data0;
    logic [LANES-1:0][SAMPLE_W-1:0] data1;
    logic [LANES-1:0]               erase0;
    logic [LANES-1:0]               erase1;
  } itr_word_t;

  // One baud sample in the elastic buffer
  typedef struct packed {
    logic                     start;
    logic                     stop;
    logic [1:0]               erase;
    logic [1:0][SAMPLE_W-1:0] data;
  } itr_baud_t;

endpackage
