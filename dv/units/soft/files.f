-Irtl
rtl/gsic_fifo.v
rtl/gsic_recip.v
rtl/gsic_soft_tanh.v
rtl/gsic_soft_unpack.v
rtl/gsic_soft_symbol.v
rtl/gsic_soft_queue.v
rtl/gsic_soft_est.v
rtl/gsic_soft_load.v
rtl/gsic_soft_scale.v
rtl/gsic_soft_sinr.v
rtl/gsic_soft.v
dv/checkers/gsic_recip_checker.sv
dv/checkers/gsic_fv_track.sv
dv/checkers/gsic_fv_soft_ref.sv
dv/checkers/gsic_soft_checker.sv
dv/checkers/gsic_fifo_checker.sv
dv/units/soft/tb_soft.sv
