-Irtl
rtl/gsic_ram_sp.v
rtl/gsic_ram_1r1w.v
rtl/gsic_buf.v
dv/checkers/gsic_buf_checker.sv
dv/units/buf/tb_buf.sv
