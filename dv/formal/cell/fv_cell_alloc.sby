# No cell is given to two frames, every frame is freed once, after its last
# reference, and gives back every cell it took, reference counts stay in range
# and no cell leaks. The allocator runs with 16 cells (its size parameter) and
# four writers. The bounded task checks the properties alone. The prove task
# adds the lemmas of the harness, which give every free cell its place in the
# free list and every owned cell its place in its frame. Its induction step is
# undecided so far, so it is not part of the formal target.
#
# The RAM wrapper is replaced by a flop model of the same timing whose words
# the harness can read.
#
# Assumptions, each stated as an assume in fv_cell_alloc.sv:
# - Reset is held in the first cycle only. The slots turn in order from the
#   first writer slot after reset.
# - Each writer starts a frame only outside one, sends later words only inside
#   one, and never past the largest frame (the unit's own assertions).
# - The writer's reference of a frame is released once, after the frame has
#   ended. An increment names a held frame that still has a reference, and
#   every decrement matches an earlier increment of the same frame, at most
#   one decrement a cycle and at most four references a frame.
# - Reader lookups are free, within the cell range.

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 36
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc yices
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS --top fv_cell_alloc bnt_pkg.sv bnt_bqm_pkg.sv fv_ram_flat.sv bnt_cell_alloc.sv fv_cell_alloc.sv
bmc: read_slang -DSYNTHESIS -DFV_NO_LEMMAS --top fv_cell_alloc bnt_pkg.sv bnt_bqm_pkg.sv fv_ram_flat.sv bnt_cell_alloc.sv fv_cell_alloc.sv
cover: read_slang -DSYNTHESIS -DFV_NO_LEMMAS --top fv_cell_alloc bnt_pkg.sv bnt_bqm_pkg.sv fv_ram_flat.sv bnt_cell_alloc.sv fv_cell_alloc.sv
prep -top fv_cell_alloc

[files]
../../../rtl/common/bnt_pkg.sv
../../../rtl/bqm/bnt_bqm_pkg.sv
fv_ram_flat.sv
../../../rtl/bqm/bnt_cell_alloc.sv
fv_cell_alloc.sv
