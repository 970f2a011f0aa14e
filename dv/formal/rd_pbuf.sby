# Proves the 12-beat prior buffer of gsic_rd: every slot is free, reserved or held, with the counts at the ports, and every beat written leaves exactly once, in order and with its own data, never while stopped.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top gsic_fv_pbuf gsic_ram_1r1w.v gsic_rd_pbuf.v gsic_fv_track.sv gsic_fv_pbuf_ref.sv gsic_fv_pbuf.sv
prep -top gsic_fv_pbuf
setundef -anyseq

[files]
rtl/gsic_defs.vh
rtl/gsic_ram_1r1w.v
rtl/gsic_rd_pbuf.v
dv/checkers/gsic_fv_track.sv
dv/checkers/gsic_fv_pbuf_ref.sv
dv/formal/gsic_fv_pbuf.sv
