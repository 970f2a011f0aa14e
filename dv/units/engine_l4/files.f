-f dv/units/engine/files.f
dv/units/engine_l4/tb_engine_l4.sv
