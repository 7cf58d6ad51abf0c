[options]
splitnets on

# The register file is compared where both of its instances sit, so every width it is
# built with is covered. The tiles are black boxes with their pins matched by name. The
# mutated copy is read with selects past the end of the padded words allowed, as the
# simulator took them. The extra tile then drives nothing and is removed before the
# match.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_tc_store rtl/common/bnt_pkg.sv rtl/common/bnt_ptp_pkg.sv rtl/common/bnt_cfg_pkg.sv rtl/fwd/bnt_fwd_pkg.sv rtl/ptp/bnt_tc_pkg.sv rtl/common/bnt_ram_rf.sv rtl/ptp/bnt_tc_store.sv rtl/macros/fakeregfile_32x46.sv
blackbox fakeregfile*
prep -top bnt_tc_store
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean
hierarchy -top bnt_tc_store -purge_lib

[gate]
read_slang -D SYNTHESIS -Wno-index-oob -Wno-range-oob --keep-hierarchy --top bnt_tc_store build/equiv/M102/rtl/common/bnt_pkg.sv build/equiv/M102/rtl/common/bnt_ptp_pkg.sv build/equiv/M102/rtl/common/bnt_cfg_pkg.sv build/equiv/M102/rtl/fwd/bnt_fwd_pkg.sv build/equiv/M102/rtl/ptp/bnt_tc_pkg.sv build/equiv/M102/rtl/common/bnt_ram_rf.sv build/equiv/M102/rtl/ptp/bnt_tc_store.sv build/equiv/M102/rtl/macros/fakeregfile_32x46.sv
blackbox fakeregfile*
prep -top bnt_tc_store
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean
hierarchy -top bnt_tc_store -purge_lib

[strategy sat]
use sat
depth 5
