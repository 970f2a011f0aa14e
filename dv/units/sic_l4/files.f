-f dv/units/sic/files.f
dv/units/sic_l4/tb_sic_l4.sv
