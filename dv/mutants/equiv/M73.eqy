[options]
splitnets on

# The fault is in the port loop of bnt_bmca, so its units, read from the same sources on
# both sides, are black boxes with their pins matched by name. The mutated copy is read
# with selects past the end of the port vectors allowed, as the simulator took them. The
# extra port then drives nothing and is removed before the match.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_bmca rtl/common/bnt_pkg.sv rtl/common/bnt_ptp_pkg.sv rtl/common/bnt_cfg_pkg.sv rtl/ptp/bnt_bmca_pkg.sv rtl/ptp/bnt_bmca_cmp.sv rtl/ptp/bnt_bmca_port.sv rtl/ptp/bnt_bmca_decide.sv rtl/ptp/bnt_bmca_master.sv rtl/ptp/bnt_bmca.sv
blackbox bnt_bmca_port* bnt_bmca_decide* bnt_bmca_master*
prep -top bnt_bmca
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean
hierarchy -top bnt_bmca -purge_lib

[gate]
read_slang -D SYNTHESIS -Wno-index-oob -Wno-range-oob --keep-hierarchy --top bnt_bmca build/equiv/M73/rtl/common/bnt_pkg.sv build/equiv/M73/rtl/common/bnt_ptp_pkg.sv build/equiv/M73/rtl/common/bnt_cfg_pkg.sv build/equiv/M73/rtl/ptp/bnt_bmca_pkg.sv build/equiv/M73/rtl/ptp/bnt_bmca_cmp.sv build/equiv/M73/rtl/ptp/bnt_bmca_port.sv build/equiv/M73/rtl/ptp/bnt_bmca_decide.sv build/equiv/M73/rtl/ptp/bnt_bmca_master.sv build/equiv/M73/rtl/ptp/bnt_bmca.sv
blackbox bnt_bmca_port* bnt_bmca_decide* bnt_bmca_master*
prep -top bnt_bmca
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean
hierarchy -top bnt_bmca -purge_lib

[strategy sat]
use sat
depth 5
