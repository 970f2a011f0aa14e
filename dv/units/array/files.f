-Irtl
rtl/gsic_fifo.v
rtl/gsic_ram_sp.v
rtl/gsic_ram_1r1w.v
rtl/gsic_array_lane.v
rtl/gsic_array_tree.v
rtl/gsic_array_norm.v
rtl/gsic_order_csd.v
rtl/gsic_array_add.v
rtl/gsic_array_rank.v
rtl/gsic_array.v
rtl/gsic_buf.v
dv/checkers/gsic_array_checker.sv
dv/checkers/gsic_buf_checker.sv
dv/checkers/gsic_fifo_checker.sv
dv/checkers/gsic_state_checker.sv
dv/units/array/tb_array.sv
