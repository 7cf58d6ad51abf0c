[options]
splitnets on

[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_addr_filter rtl/common/bnt_pkg.sv rtl/common/bnt_ptp_pkg.sv rtl/common/bnt_cfg_pkg.sv rtl/fwd/bnt_addr_filter.sv
prep -top bnt_addr_filter
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_addr_filter build/equiv/M67/rtl/common/bnt_pkg.sv build/equiv/M67/rtl/common/bnt_ptp_pkg.sv build/equiv/M67/rtl/common/bnt_cfg_pkg.sv build/equiv/M67/rtl/fwd/bnt_addr_filter.sv
prep -top bnt_addr_filter
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean

[strategy sat]
use sat
depth 5
