-f dv/units/engine/files.f
dv/units/engine_cascade/tb_engine_cascade.sv
