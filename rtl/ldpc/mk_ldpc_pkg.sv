// LDPC decoder types

package mk_ldpc_pkg;

  import mk_pkg::*;

  // Value widths
  localparam int APP_W = 8;
  localparam int APP_MAX = 127;
  localparam int Q_W = 9;
  localparam int MAG_W = 5;
  localparam int MAG_MAX = 31;
  localparam int MSG_W = 6;
  localparam int ITER_W = 8;

  // Position of a block in its layer, up to 64 blocks
  localparam int POS_W = 6;

  // Lanes per RAM of the message and sign stores, at most sixteen tiles each
  localparam int MSG_GROUP_LANES = 32;
  localparam int SIGN_GROUP_LANES = 64;

  // Decoder list entry as the loader writes it
  localparam int ENTRY_W = 17;

  typedef struct packed {
    logic               last;
    logic [SHIFT_W-1:0] shift;
    logic [COL_W-1:0]   column;
  } code_entry_t;

  // Stored check message of one lane
  typedef struct packed {
    logic             sign;
    logic [POS_W-1:0] index;
    logic [MAG_W-1:0] min2;
    logic [MAG_W-1:0] min1;
  } cn_msg_t;

  // Minimum search state of one lane
  typedef struct packed {
    logic             sign;
    logic [POS_W-1:0] index;
    logic [MAG_W-1:0] min2;
    logic [MAG_W-1:0] min1;
  } cn_acc_t;

  // Sideband of one block in the read pipeline
  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic               iteration_end;
    logic               no_message;
    logic [POS_W-1:0]   pos;
    logic [LAYER_W-1:0] layer;
    logic [NNZ_W-1:0]   entry;
    logic [SHIFT_W-1:0] shift;
    logic [COL_W-1:0]   column;
  } read_side_t;

  // Block as the minimum search hands it to the write phase
  typedef struct packed {
    logic [NNZ_W-1:0]   entry;
    logic [SHIFT_W-1:0] shift;
    logic [COL_W-1:0]   column;
  } block_tag_t;

  // Sideband of one block in the write pipeline
  typedef struct packed {
    logic               valid;
    logic               squash;
    logic [SHIFT_W-1:0] shift;
    logic [COL_W-1:0]   column;
  } write_side_t;

  // Normalize a magnitude by 0.75, rounding half up
  function automatic logic [MAG_W-1:0] normalize(input logic [MAG_W-1:0] magnitude);
    return MAG_W'((3 * int'(magnitude) + 2) >> 2);
  endfunction

endpackage
