rtl/common/bnt_pkg.sv
rtl/common/bnt_ptp_pkg.sv
rtl/common/bnt_cfg_pkg.sv
rtl/common/bnt_ram_sp.sv
rtl/sup/bnt_node_table_pkg.sv
rtl/sup/bnt_node_table.sv
rtl/sup/bnt_sup_tx.sv
rtl/sup/bnt_sup_rx.sv
rtl/sup/bnt_sup.sv
