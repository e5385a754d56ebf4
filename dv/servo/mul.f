../../rtl/servo/abq_servo_mul.sv
tb_abq_servo_mul.sv
