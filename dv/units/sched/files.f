-Irtl
rtl/gsic_sched.v
dv/checkers/gsic_sched_checker.sv
dv/checkers/gsic_state_checker.sv
dv/units/sched/tb_sched.sv
