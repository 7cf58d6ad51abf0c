[tasks]
bmc
cover

[options]
bmc: mode bmc
# bounded: 24 cycles are reset, the flush of four sets and about nine requests
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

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
