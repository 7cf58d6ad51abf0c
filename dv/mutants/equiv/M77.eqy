[options]
splitnets on

# The comparators read the same sources on both sides, so they are black boxes.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_bmca_decide rtl/common/bnt_pkg.sv rtl/common/bnt_ptp_pkg.sv rtl/common/bnt_cfg_pkg.sv rtl/ptp/bnt_bmca_pkg.sv rtl/ptp/bnt_bmca_cmp.sv rtl/ptp/bnt_bmca_decide.sv
blackbox bnt_bmca_cmp*
prep -top bnt_bmca_decide
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_bmca_decide build/equiv/M77/rtl/common/bnt_pkg.sv build/equiv/M77/rtl/common/bnt_ptp_pkg.sv build/equiv/M77/rtl/common/bnt_cfg_pkg.sv build/equiv/M77/rtl/ptp/bnt_bmca_pkg.sv build/equiv/M77/rtl/ptp/bnt_bmca_cmp.sv build/equiv/M77/rtl/ptp/bnt_bmca_decide.sv
blackbox bnt_bmca_cmp*
prep -top bnt_bmca_decide
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean

[strategy sat]
use sat
depth 5

# Every partition is checked in one run, which saves the start-up of one solver per net.
[collect *]
group *
