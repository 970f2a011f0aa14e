-Irtl
rtl/gsic_fifo.v
rtl/gsic_ram_1r1w.v
rtl/gsic_recip.v
rtl/gsic_ldl_mem.v
rtl/gsic_ldl_lane.v
rtl/gsic_ldl_pipe.v
rtl/gsic_ldl_seq.v
rtl/gsic_ldl.v
rtl/gsic_order_tree.v
rtl/gsic_order_weight.v
rtl/gsic_order_csd.v
rtl/gsic_order_filter.v
rtl/gsic_order_chain.v
rtl/gsic_order.v
dv/checkers/gsic_recip_checker.sv
dv/checkers/gsic_ldl_checker.sv
dv/checkers/gsic_order_checker.sv
dv/checkers/gsic_fifo_checker.sv
dv/checkers/gsic_state_checker.sv
dv/units/engine/tb_engine.sv
