# M31: lowest() starts its loop at LANES + 1, so its first two passes read
# mask[17] and mask[16], past the top of the mask. A Verilog simulator reads X
# there and the if skips it, and Verilator reads zero, so simulation matches
# the original. Synthesis may resolve each X either way. Read as one, they
# would give 1 (lane 17) or 0 (lane 16) before the in-range lanes take over, so
# only an all-zero mask can change the result (1 instead of 0). The chain has
# an all-zero mask only on gram_target while gram_want is low, never in the
# downdate state. The mutant's X bits are free values in every cycle here, so
# the proof holds for any resolution.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top gsic_miter_m31 gsic_miter_m31.sv gsic_order_chain.v gsic_order_chain_mutant.v gsic_order_tree.v gsic_order_csd.v gsic_fifo.v
hierarchy -top gsic_miter_m31
proc
opt_clean
# The mutant's out-of-range reads sit in the mux chains that its two lowest()
# calls select on. Their X bits become free inputs, one per call.
select -assert-none t:$anyseq
setundef -anyseq w:u_mutant.dd_left_reg w:u_mutant.gram_left_reg %u %co1:+$mux[S] t:$mux %i
select -assert-count 2 t:$anyseq
memory_map
# Unreset registers of both copies start from the same value
setundef -zero -init

[files]
gsic_defs.vh
gsic_order_chain.v
gsic_order_chain_mutant.v
gsic_order_tree.v
gsic_order_csd.v
gsic_fifo.v
gsic_miter_m31.sv
