-Irtl
rtl/gsic_recip.v
dv/checkers/gsic_recip_checker.sv
dv/units/recip/tb_recip.sv
