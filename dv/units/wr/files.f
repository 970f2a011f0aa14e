-Irtl
rtl/gsic_fifo.v
rtl/gsic_wr.v
dv/checkers/gsic_wr_checker.sv
dv/checkers/gsic_fifo_checker.sv
dv/units/wr/tb_wr.sv
