-Irtl
rtl/gsic_fifo.v
rtl/gsic_llr_bit.v
rtl/gsic_llr.v
dv/checkers/gsic_llr_checker.sv
dv/checkers/gsic_fifo_checker.sv
dv/units/llr/tb_llr.sv
