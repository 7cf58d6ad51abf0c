# No frame of the node's own or of a proxied source is reserved for a ring
# port. The engine runs whole, in its one configuration (four contexts per
# ingress port, a 64-entry proxy node table), with the reboot hold cut to two
# cycles. The proof is unbounded, by k-induction of depth 2 over the lemmas
# in the harness.
#
# Assumptions, each stated as an assume in fv_own_frame.sv:
# - Reset is held in the first cycle only.
# - Every ingress port takes write starts, header records and end records in
#   frame order, at most four frames open, each record with its own port
#   number (the contract of the engine's own assertions).
# - Frames of A and B carry their mark in the top bit of the handle. The mark
#   equals, at the header decision, whether the source address is the own MAC
#   or, in HSR-SAN, held by the proxy node table. Frames of C and of the
#   generator carry no mark. The handle is otherwise free.
# - The queue manager answers each reservation one cycle later, with any
#   result.
# - The duplicate table answers with any bits, in request order, at most eight
#   requests in flight, and its flush busy flag is free.
# - The clock holds one parked Sync at a time and gives back the work item it
#   took, whole or with every copy cleared.
# - No cut-through end or tail report comes for C. Every other input is free.
#
# The property is checked at the reservation, so a marked frame is never
# reserved for A or B, and so never enqueued there.
#
# The cut_key task proves, under the same assumptions, that a cut-through claim
# of a ring port in the hold stage never takes a key that its slot (while
# taken), an own entry of its tail queue or its clear register still holds.
# The proof is unbounded, by k-induction of depth 2. The task defines
# FV_CUT_KEY, which swaps the own-mark lemmas for lemmas on the cut-through copy
# between its header decision and its claim. The cover task also reaches a
# cut-through claim on each ring port and a header decision of A that meets an
# owed key.

[tasks]
prove
cover
cut_key

[options]
prove: mode prove
prove: depth 2
cut_key: mode prove
cut_key: depth 2
cover: mode cover
cover: depth 12
# the witness files of the cover traces are kept, VCD output takes minutes here
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
~cut_key: read_slang -DSYNTHESIS --top fv_own_frame bnt_pkg.sv bnt_ptp_pkg.sv bnt_cfg_pkg.sv bnt_fwd_pkg.sv bnt_fifo.sv bnt_addr_filter.sv bnt_proxy_table.sv bnt_fwd_port.sv bnt_fwd_hold.sv bnt_fwd_commit.sv bnt_fwd.sv fv_own_frame.sv
cut_key: read_slang -DSYNTHESIS -DFV_CUT_KEY --top fv_own_frame bnt_pkg.sv bnt_ptp_pkg.sv bnt_cfg_pkg.sv bnt_fwd_pkg.sv bnt_fifo.sv bnt_addr_filter.sv bnt_proxy_table.sv bnt_fwd_port.sv bnt_fwd_hold.sv bnt_fwd_commit.sv bnt_fwd.sv fv_own_frame.sv
prep -top fv_own_frame

[files]
../../../rtl/common/bnt_pkg.sv
../../../rtl/common/bnt_ptp_pkg.sv
../../../rtl/common/bnt_cfg_pkg.sv
../../../rtl/common/bnt_fifo.sv
../../../rtl/fwd/bnt_fwd_pkg.sv
../../../rtl/fwd/bnt_addr_filter.sv
../../../rtl/fwd/bnt_proxy_table.sv
../../../rtl/fwd/bnt_fwd_port.sv
../../../rtl/fwd/bnt_fwd_hold.sv
../../../rtl/fwd/bnt_fwd_commit.sv
../../../rtl/fwd/bnt_fwd.sv
fv_own_frame.sv
