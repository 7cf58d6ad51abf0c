[options]
splitnets off

# The defaults of the table are those of its one instance.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_proxy_table rtl/common/bnt_pkg.sv rtl/fwd/bnt_proxy_table.sv
prep -top bnt_proxy_table
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_proxy_table build/equiv/M71/rtl/common/bnt_pkg.sv build/equiv/M71/rtl/fwd/bnt_proxy_table.sv
prep -top bnt_proxy_table
flatten
memory_map
rename -hide w:*.i_* w:*.o_*
opt_clean

# Every register is matched, so one step is enough. Whole nets keep the partitions few.
[strategy sat]
use sat
depth 1

