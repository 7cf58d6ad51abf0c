rtl/common/bnt_pkg.sv
rtl/common/bnt_ptp_pkg.sv
rtl/common/bnt_cfg_pkg.sv
rtl/ptp/bnt_servo_pkg.sv
rtl/ptp/bnt_servo_mul.sv
rtl/ptp/bnt_servo_loop.sv
rtl/ptp/bnt_servo.sv
