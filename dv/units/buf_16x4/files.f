-f dv/units/buf/files.f
dv/units/buf_16x4/tb_buf_16x4.sv
