// Recovery unit types

package mk_recovery_pkg;

  // Register region and fields
  localparam int REG_ADDR_W = 12;
  localparam int AREA_W = 256;
  localparam int AREA_WORD_W = 3;
  localparam int TAP_W = 12;
  localparam int TAPS = 32;

  // Register offsets within a slot
  localparam logic [7:0] OFF_STATUS = 8'h00;
  localparam logic [7:0] OFF_FIRST = 8'h04;
  localparam logic [7:0] OFF_CMD = 8'h08;
  localparam logic [7:0] OFF_ERROR = 8'h0C;
  localparam logic [7:0] OFF_LIMITS = 8'h10;
  localparam logic [7:0] OFF_ERASE = 8'h14;
  localparam logic [7:0] OFF_WINDOW = 8'h18;
  localparam logic [7:0] OFF_TARGET = 8'h1C;
  localparam logic [7:0] OFF_TAP = 8'h40;

  // Command operations
  localparam logic [1:0] OP_REDECODE = 2'd1;
  localparam logic [1:0] OP_RELEASE = 2'd2;

  // Slot states
  typedef enum logic [2:0] {
    RS_EMPTY  = 3'd0,
    RS_HELD   = 3'd1,
    RS_SETUP  = 3'd2,
    RS_JOB    = 3'd3,
    RS_RESULT = 3'd4
  } rslot_e;

  // Command outcomes
  typedef enum logic [2:0] {
    RE_NONE  = 3'd0,
    RE_EMPTY = 3'd1,
    RE_BUSY  = 3'd2,
    RE_CODE  = 3'd3,
    RE_OP    = 3'd4
  } rerror_e;

  // Area sequence steps
  typedef enum logic [2:0] {
    SQ_IDLE,
    SQ_READ,
    SQ_WAIT1,
    SQ_WAIT2,
    SQ_MERGE,
    SQ_FIR1,
    SQ_FIR2,
    SQ_REQUEST
  } seq_e;

  // Settings of one slot
  typedef struct packed {
    logic [7:0]  iter_limit;
    logic [2:0]  global_limit;
    logic [1:0]  erase_mode;
    logic [15:0] erase_start;
    logic [15:0] erase_length;
    logic [7:0]  g1;
    logic [7:0]  g2;
  } rsettings_t;

  // Fields that a re-decode replaces
  typedef struct packed {
    logic limits;
    logic erase;
    logic target;
    logic fir;
  } rmask_t;

endpackage
