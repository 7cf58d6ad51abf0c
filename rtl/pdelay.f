rtl/common/bnt_pkg.sv
rtl/common/bnt_ptp_pkg.sv
rtl/common/bnt_cfg_pkg.sv
rtl/common/bnt_fifo.sv
rtl/ptp/bnt_pdelay_pkg.sv
rtl/ptp/bnt_pdelay_calc.sv
rtl/ptp/bnt_pdelay_resp.sv
rtl/ptp/bnt_pdelay.sv
