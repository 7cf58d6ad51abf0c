[options]
splitnets on

# Both copies start from the state that one reset cycle of the destination side leaves.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_sync_pulse rtl/common/bnt_sync_pulse.sv
prep -top bnt_sync_pulse
sim -clock i_dst_clk -resetn i_dst_rst_n -rstlen 1 -n 1 -w bnt_sync_pulse
rename -hide w:*.i_* w:*.o_*
opt_clean

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --top bnt_sync_pulse build/equiv/M65/rtl/common/bnt_sync_pulse.sv
prep -top bnt_sync_pulse
sim -clock i_dst_clk -resetn i_dst_rst_n -rstlen 1 -n 1 -w bnt_sync_pulse
rename -hide w:*.i_* w:*.o_*
opt_clean

# The last toggle level differs only until the first destination edge out of reset, and
# the armed flag that gates the pulse is 0 until then. Both stay unmatched, so they fall
# into the partition of the pulse, where every matched register is a free input in every
# cycle and PDR proves the partition over every reachable state.
[match *]
gold-nomatch dst_last_r
gold-nomatch dst_armed_r

[strategy pdr]
use sby
engine abc pdr
