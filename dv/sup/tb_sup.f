rtl/common/bnt_pkg.sv
rtl/common/bnt_ptp_pkg.sv
rtl/sup/bnt_sup_tx.sv
rtl/sup/bnt_sup_rx.sv
rtl/sup/bnt_sup.sv
dv/sup/tb_sup.sv
