// Equalizer field layout

package mk_eq_pkg;

  localparam int TAPS = 16;
  localparam int TAP_W = 12;
  localparam int TARGET_W = 8;
  localparam int ERR_W = 11;
  localparam int ENERGY_ACC_W = 36;
  localparam int ENERGY_BEATS = 4096;
  localparam int ENERGY_SHIFT = 15;

endpackage
