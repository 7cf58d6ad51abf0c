rtl/common/bnt_pkg.sv
rtl/common/bnt_ptp_pkg.sv
rtl/common/bnt_cfg_pkg.sv
rtl/ptp/bnt_frame_gen.sv
