# Proves the xbar queue and slot sums of gsic_soft at four layers: every entry pushed is taken exactly once and in order with its own x6, xb_valid only with an entry, no push into a full queue, a group's first entry taken only while a set is free, at most two free sets, and every slot sum equal to the sum of the v taken into its set and layer since its group's first entry.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top gsic_fv_soft gsic_soft_queue.v gsic_fv_track.sv gsic_fv_soft_ref.sv gsic_fv_soft.sv
prep -top gsic_fv_soft
setundef -anyseq

[files]
rtl/gsic_defs.vh
rtl/gsic_soft_queue.v
dv/checkers/gsic_fv_track.sv
dv/checkers/gsic_fv_soft_ref.sv
dv/formal/gsic_fv_soft.sv
