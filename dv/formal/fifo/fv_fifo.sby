# The FIFO gives back every accepted word once and in order, and its count
# and flags follow the words it holds. Four entries of two bits, once with the
# head read from the array and once from the head flop. One word, pushed at a
# free moment with a free value, is followed to the head. The users keep to
# the FIFO's contract: no push into a full FIFO without a pop, and no pop from
# an empty one. The proof is unbounded (PDR).

[tasks]
mem prove_task
reg prove_task
cover

[options]
prove_task: mode prove
cover: mode cover
cover: depth 12

[engines]
prove_task: abc pdr
cover: smtbmc yices

[script]
mem: read_slang -DSYNTHESIS --top fv_fifo -G HEAD_REG=0 bnt_fifo.sv fv_fifo.sv
reg: read_slang -DSYNTHESIS --top fv_fifo -G HEAD_REG=1 bnt_fifo.sv fv_fifo.sv
cover: read_slang -DSYNTHESIS --top fv_fifo -G HEAD_REG=1 bnt_fifo.sv fv_fifo.sv
prep -top fv_fifo

[files]
../../../rtl/common/bnt_fifo.sv
fv_fifo.sv
