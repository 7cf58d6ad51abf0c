[options]
splitnets on

# Port nets of flattened submodules alias their drivers and give conflicting matches, so
# their names are hidden along with the RAM wrapper glue.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_node_table rtl/common/bnt_pkg.sv rtl/common/bnt_ptp_pkg.sv rtl/common/bnt_cfg_pkg.sv rtl/common/bnt_ram_sp.sv rtl/sup/bnt_node_table_pkg.sv rtl/sup/bnt_node_table.sv rtl/macros/bnt_fakeram_model.sv rtl/macros/fakeram7_2048x39.sv rtl/macros/fakeram7_256x32.sv rtl/macros/fakeram_256x128.sv rtl/macros/fakeram_256x64.sv rtl/macros/fakeram_512x8.sv
blackbox fakeram*
prep -top bnt_node_table
flatten
memory_map
rename -hide w:*.g_macros.* w:*.i_* w:*.o_*
opt_clean

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_node_table build/equiv/M49/rtl/common/bnt_pkg.sv build/equiv/M49/rtl/common/bnt_ptp_pkg.sv build/equiv/M49/rtl/common/bnt_cfg_pkg.sv build/equiv/M49/rtl/common/bnt_ram_sp.sv build/equiv/M49/rtl/sup/bnt_node_table_pkg.sv build/equiv/M49/rtl/sup/bnt_node_table.sv build/equiv/M49/rtl/macros/bnt_fakeram_model.sv build/equiv/M49/rtl/macros/fakeram7_2048x39.sv build/equiv/M49/rtl/macros/fakeram7_256x32.sv build/equiv/M49/rtl/macros/fakeram_256x128.sv build/equiv/M49/rtl/macros/fakeram_256x64.sv build/equiv/M49/rtl/macros/fakeram_512x8.sv
blackbox fakeram*
prep -top bnt_node_table
flatten
memory_map
rename -hide w:*.g_macros.* w:*.i_* w:*.o_*
opt_clean

# From the second cycle on, s4_age_r equals s4_r.now minus the stamps in s4_data_r, because
# all three load from stage 3 in the same cycle. They stay unmatched together with the age
# they load from, so they share a partition with the scan result, and k-induction proves
# it from any state.
[match *]
gold-nomatch s3_age*
gold-nomatch s4_age_r*
gold-nomatch s4_data_r*
gold-nomatch s4_r*

[strategy induction]
use sby
depth 3
engine smtbmc yices
