// Sector scheduler types

package mk_sched_pkg;

  // Time, credit and zone field widths
  localparam int TIME_W = 24;
  localparam int CREDIT_W = 24;
  localparam int BUDGET_W = 20;
  localparam int SECTOR_TIME_W = 16;
  localparam int COST_W = 16;
  localparam int GLOBAL_W = 3;
  localparam int ITER_W = 8;
  localparam int CYCLES_W = 16;

  // Ghost admission serial, wide enough to tell every record of the ring apart
  localparam int SERIAL_W = 8;

  // Record states
  typedef enum logic [2:0] {
    REC_EMPTY   = 3'd0,
    REC_WAIT    = 3'd1,
    REC_LINE    = 3'd2,
    REC_PARAM   = 3'd3,
    REC_READY   = 3'd4,
    REC_DECODE  = 3'd5,
    REC_DECIDED = 3'd6,
    REC_COMMIT  = 3'd7
  } rec_state_e;

  // Buffer owners
  typedef enum logic [2:0] {
    OWN_FREE     = 3'd0,
    OWN_LINE     = 3'd1,
    OWN_PARAM    = 3'd2,
    OWN_HELD     = 3'd3,
    OWN_ENGINE   = 3'd4,
    OWN_COMMIT   = 3'd5,
    OWN_RECOVERY = 3'd6,
    OWN_RJOB     = 3'd7
  } owner_e;

  // Engine states
  typedef enum logic [1:0] {
    ENG_IDLE  = 2'd0,
    ENG_BUSY  = 2'd1,
    ENG_ABORT = 2'd2
  } engine_state_e;

endpackage
