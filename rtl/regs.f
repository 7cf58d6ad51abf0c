rtl/common/bnt_pkg.sv
rtl/common/bnt_ptp_pkg.sv
rtl/common/bnt_cfg_pkg.sv
rtl/regs/bnt_regs_pkg.sv
rtl/regs/bnt_regs_status.sv
rtl/regs/bnt_stats.sv
rtl/regs/bnt_regs.sv
