rtl/common/bnt_pkg.sv
rtl/common/bnt_ptp_pkg.sv
rtl/common/bnt_cfg_pkg.sv
rtl/ptp/bnt_bmca_pkg.sv
rtl/ptp/bnt_bmca_cmp.sv
rtl/ptp/bnt_bmca_port.sv
rtl/ptp/bnt_bmca_decide.sv
rtl/ptp/bnt_bmca_master.sv
rtl/ptp/bnt_bmca.sv
