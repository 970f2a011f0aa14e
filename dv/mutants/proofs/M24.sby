# M24: reset value of cur_len_reg set to all ones
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top gsic_miter_m24 gsic_miter_m24.sv gsic_rd_land.v gsic_rd_land_mutant.v gsic_rd_ybuf.v gsic_rd_pbuf.v gsic_ram_1r1w.v
prep -flatten -top gsic_miter_m24
memory_map
# Unreset registers of both copies start from the same value
setundef -zero -init

[files]
gsic_defs.vh
gsic_rd_land.v
gsic_rd_land_mutant.v
gsic_rd_ybuf.v
gsic_rd_pbuf.v
gsic_ram_1r1w.v
gsic_miter_m24.sv
