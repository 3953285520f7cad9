// Framing field layout

package mk_frame_pkg;

  localparam int MARK_W = 32;
  localparam int DIST_W = 6;
  localparam int POS_W = 16;
  localparam int QUAL_BITS = 32;
  localparam int QUAL_EXT_W = 5;
  localparam int QUAL_BREAKS_W = 4;
  localparam int BREAK_HIST = 64;
  localparam int BREAKS_W = 6;

  typedef struct packed {
    logic [5:0]               sm1_len;
    logic [7:0]               gap_len;
    logic [31:0]              sm1_pattern;
    logic [5:0]               sm2_len;
    logic                     sm2_en;
    logic [31:0]              sm2_pattern;
    logic [15:0]              sync_start;
    logic [15:0]              sync_len;
    logic [7:0]               sync_margin;
    logic [3:0]               sm1_tol;
    logic [3:0]               sm2_tol;
    logic [QUAL_BREAKS_W-1:0] qual_breaks;
    logic [QUAL_EXT_W-1:0]    qual_ext;
  } frame_fields_t;

  // Unpack rows 2 and 3, whose other bits belong to the write path
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic frame_fields_t frame_fields(input logic [1:0][127:0] rows);
    frame_fields_t fields;
    fields.sm1_len = rows[0][21:16];
    fields.gap_len = rows[0][31:24];
    fields.sm1_pattern = rows[0][63:32];
    fields.sm2_len = rows[1][5:0];
    fields.sm2_en = rows[1][7];
    fields.sm2_pattern = rows[1][63:32];
    fields.sync_start = rows[1][79:64];
    fields.sync_len = rows[1][95:80];
    fields.sync_margin = rows[1][103:96];
    fields.sm1_tol = rows[1][107:104];
    fields.sm2_tol = rows[1][111:108];
    fields.qual_breaks = rows[1][115:112];
    fields.qual_ext = rows[1][124:120];
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
