# No set of the node table holds one MAC in two valid ways, and a learn or a
# lookup by MAC hits one way at most. The table runs at its full size (64
# sets of four ways). The proof is unbounded, by k-induction.
#
# The RAM wrapper is replaced by a model that keeps one watched set, chosen
# freely and held, and returns free data for every other set. The pipeline
# merges and forwards only between operations on the same set, so what the
# watched set holds depends on no other set.
#
# Assumptions, each stated as an assume in fv_node_table.sv:
# - Reset is held in the first cycle only.
# - A port strobes a learn only when its previous learn has been taken.
# - Every other input is free: MACs, node types, commands, the tick period
#   and both forget times.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 80
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top fv_node_table bnt_pkg.sv bnt_node_table_pkg.sv fv_ram_watch.sv bnt_node_table.sv fv_node_table.sv
prep -top fv_node_table

[files]
../../../rtl/common/bnt_pkg.sv
../../../rtl/sup/bnt_node_table_pkg.sv
../../../rtl/sup/bnt_node_table.sv
fv_ram_watch.sv
fv_node_table.sv
