# Proves the write bursts of gsic_wr at a 16-bit address: every AW is 1 to 4 beats of 128 bytes inside one 4 KB page, each W burst has exactly its AW's length with WLAST on the last beat, and AW and W hold until accepted.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top gsic_fv_wr gsic_fifo.v gsic_wr.v gsic_fv_wr.sv
prep -top gsic_fv_wr
setundef -anyseq

[files]
rtl/gsic_defs.vh
rtl/gsic_fifo.v
rtl/gsic_wr.v
dv/formal/gsic_fv_wr.sv
