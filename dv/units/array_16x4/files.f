-f dv/units/array/files.f
dv/units/array_16x4/tb_array_16x4.sv
