+incdir+rtl
rtl/gsic_ram_1r1w.v
rtl/gsic_ram_sp.v
dv/gate/gsic_gate_top.v
dv/tb/gsic_tb_pkg.sv
dv/checkers/gsic_axi4_checker.sv
dv/checkers/gsic_axil_checker.sv
dv/checkers/gsic_cut_checker.sv
dv/checkers/gsic_wplace_checker.sv
dv/checkers/gsic_prior_checker.sv
dv/checkers/gsic_top_bind.sv
dv/tb/gsic_axi_mem.sv
dv/tb/gsic_fw_model.sv
dv/tb/gsic_slot_producer.sv
dv/tb/gsic_scoreboard.sv
dv/tb/gsic_tb_top.sv
