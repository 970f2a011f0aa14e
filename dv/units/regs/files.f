-Irtl
rtl/gsic_regs_axil.v
rtl/gsic_regs_cpl.v
rtl/gsic_regs_desc.v
rtl/gsic_regs_ring.v
rtl/gsic_regs.v
dv/checkers/gsic_regs_checker.sv
dv/checkers/gsic_state_checker.sv
dv/units/regs/tb_regs.sv
