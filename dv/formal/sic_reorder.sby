# Proves the RE interleaver of gsic_sic (rtl/gsic_sic_reorder.v) at four layers against a model of the stage loop: every estimate written is popped exactly once, in launch, slot and layer order, with its own layer's scalars and est_last, no cell or bank entry is read before its write or written again before it is read, and the writer never meets a half the reorder has let go; in op SOFT also that each word carries the scale sent for its own group and layer and is read only after that scale has arrived.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top gsic_fv_reorder gsic_ram_1r1w.v gsic_fifo.v gsic_sic_reorder.v gsic_fv_reorder.sv
prep -top gsic_fv_reorder
setundef -anyseq

[files]
rtl/gsic_defs.vh
rtl/gsic_ram_1r1w.v
rtl/gsic_fifo.v
rtl/gsic_sic_reorder.v
dv/formal/gsic_fv_reorder.sv
