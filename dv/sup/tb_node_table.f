rtl/common/bnt_pkg.sv
rtl/common/bnt_ram_sp.sv
rtl/sup/bnt_node_table_pkg.sv
rtl/sup/bnt_node_table.sv
dv/sup/tb_node_table.sv
