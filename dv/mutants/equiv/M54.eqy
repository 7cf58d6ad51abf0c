[options]
splitnets on

# The counter array is read as flops, not as a memory, so each slot is a register of its
# own. Both copies start from the state one reset cycle leaves, and the optimizer then
# replaces every counter that can only hold 0 with a constant. The mutant gives every
# empty slot such a counter, whose event bit is tied to 0.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --no-implicit-memories --top bnt_stats rtl/common/bnt_pkg.sv rtl/common/bnt_ptp_pkg.sv rtl/common/bnt_cfg_pkg.sv rtl/regs/bnt_regs_pkg.sv rtl/regs/bnt_stats.sv
prep -top bnt_stats
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w bnt_stats
opt -full
opt_dff -sat
opt_clean

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --no-implicit-memories --top bnt_stats build/equiv/M54/rtl/common/bnt_pkg.sv build/equiv/M54/rtl/common/bnt_ptp_pkg.sv build/equiv/M54/rtl/common/bnt_cfg_pkg.sv build/equiv/M54/rtl/regs/bnt_regs_pkg.sv build/equiv/M54/rtl/regs/bnt_stats.sv
prep -top bnt_stats
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w bnt_stats
opt -full
opt_dff -sat
opt_clean

[strategy sat]
use sat
depth 5
