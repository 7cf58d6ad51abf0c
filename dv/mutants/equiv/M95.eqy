[options]
splitnets on

# The extra receiver reads and drives only elements past the end of its vectors. The
# mutated copy is read with those selects allowed, as the simulator took them, so it
# reads nothing and drives nothing and is removed before the match.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_sup rtl/common/bnt_pkg.sv rtl/common/bnt_ptp_pkg.sv rtl/sup/bnt_sup_tx.sv rtl/sup/bnt_sup_rx.sv rtl/sup/bnt_sup.sv
prep -top bnt_sup
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean

[gate]
read_slang -D SYNTHESIS -Wno-index-oob -Wno-range-oob --keep-hierarchy --top bnt_sup build/equiv/M95/rtl/common/bnt_pkg.sv build/equiv/M95/rtl/common/bnt_ptp_pkg.sv build/equiv/M95/rtl/sup/bnt_sup_tx.sv build/equiv/M95/rtl/sup/bnt_sup_rx.sv build/equiv/M95/rtl/sup/bnt_sup.sv
prep -top bnt_sup
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean

[strategy sat]
use sat
depth 5
