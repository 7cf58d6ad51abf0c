# One key never wins one bit twice without a clear between, and every
# response comes four cycles after its request with its tag. The table runs
# with four sets per way and full-width keys. The proof is bounded at 22
# cycles: reset, the flush after it and six requests with their responses.
#
# Assumptions, each stated as an assume in fv_dup_once.sv:
# - Reset is held in the first cycle only, and no flush is requested after
#   the one that follows it.
# - Requests use at most four keys, chosen freely in the first cycle, along
#   with the watched bit.
# - The age clock is stopped and the forget time, free otherwise, is never
#   zero, so no entry ages and with four keys none is evicted.

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top fv_dup_once bnt_pkg.sv bnt_dup_pkg.sv bnt_ram_sp.sv bnt_hash_way.sv bnt_dup.sv fv_dup_once.sv
prep -top fv_dup_once

[files]
../../../rtl/common/bnt_pkg.sv
../../../rtl/common/bnt_ram_sp.sv
../../../rtl/dup/bnt_dup_pkg.sv
../../../rtl/dup/bnt_hash_way.sv
../../../rtl/dup/bnt_dup.sv
fv_dup_once.sv
