[options]
splitnets on

[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_sup_rx rtl/common/bnt_pkg.sv rtl/common/bnt_ptp_pkg.sv rtl/sup/bnt_sup_rx.sv
prep -top bnt_sup_rx
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_sup_rx build/equiv/M97/rtl/common/bnt_pkg.sv build/equiv/M97/rtl/common/bnt_ptp_pkg.sv build/equiv/M97/rtl/sup/bnt_sup_rx.sv
prep -top bnt_sup_rx
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean

[strategy sat]
use sat
depth 5
