// Conditioning field layout

package mk_cond_pkg;

  localparam int B_W = 14;
  localparam int G_W = 16;
  localparam int X_W = 10;
  localparam int Q_W = 16;
  localparam int T_W = 25;
  localparam int P_W = 27;

  localparam int B_FRAC = 6;
  localparam int G_FRAC = 12;
  localparam int ASYM_SHIFT = 14;
  localparam logic [G_W-1:0] G_UNITY = 16'd4096;

  localparam int LOOKAHEAD = 3;
  localparam int EV_COUNT_W = 2;
  localparam int EV_PRE_W = 2;
  localparam int EV_POST_W = 8;

  typedef struct packed {
    logic [3:0]            blr_shift;
    logic                  blr_en;
    logic [7:0]            asym;
    logic [7:0]            agc_gain0;
    logic [6:0]            agc_target;
    logic [3:0]            agc_shift;
    logic                  agc_en;
    logic [7:0]            ta_threshold;
    logic [7:0]            drop_threshold;
    logic                  ta_en;
    logic                  drop_en;
    logic [EV_COUNT_W-1:0] ta_count;
    logic [EV_COUNT_W-1:0] drop_count;
    logic [EV_PRE_W-1:0]   erase_pre;
    logic [EV_POST_W-1:0]  erase_post;
  } cond_fields_t;

  // Unpack the conditioning row, whose other bits are reserved
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cond_fields_t cond_fields(input logic [127:0] row);
    cond_fields_t fields;
    fields.blr_shift = row[3:0];
    fields.blr_en = row[4];
    fields.asym = row[15:8];
    fields.agc_gain0 = row[23:16];
    fields.agc_target = row[30:24];
    fields.agc_shift = row[35:32];
    fields.agc_en = row[36];
    fields.ta_threshold = row[47:40];
    fields.drop_threshold = row[55:48];
    fields.ta_en = row[56];
    fields.drop_en = row[57];
    fields.ta_count = row[59:58];
    fields.drop_count = row[61:60];
    fields.erase_pre = row[63:62];
    fields.erase_post = row[71:64];
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
