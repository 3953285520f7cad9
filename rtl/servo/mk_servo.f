rtl/common/mk_pkg.sv
rtl/common/mk_fifo.sv
rtl/common/mk_zone_hold.sv
rtl/servo/mk_servo_pkg.sv
rtl/servo/mk_servo_rec_pkg.sv
rtl/servo/mk_servo_phase.sv
rtl/servo/mk_servo_viterbi.sv
rtl/servo/mk_servo_dft.sv
rtl/servo/mk_servo_pes.sv
rtl/servo/mk_servo_out.sv
rtl/servo/mk_servo.sv
