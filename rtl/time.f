rtl/common/bnt_pkg.sv
rtl/common/bnt_ptp_pkg.sv
rtl/common/bnt_cfg_pkg.sv
rtl/time/bnt_time_base.sv
rtl/time/bnt_pulse_gen.sv
