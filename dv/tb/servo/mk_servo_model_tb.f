-f rtl/servo/mk_servo.f
dv/tb/servo/mk_servo_model_tb.sv
