`verilator_config
// Shared testbench files that make lint-tb reads but does not yet hold clean
lint_off -file "*dv/tb/gsic_tb_pkg.sv"
lint_off -file "*dv/tb/gsic_axi_mem.sv"
lint_off -file "*dv/tb/gsic_fw_model.sv"
lint_off -file "*dv/tb/gsic_scoreboard.sv"
lint_off -file "*dv/tb/gsic_slot_producer.sv"
lint_off -file "*dv/tb/gsic_tb_top.sv"
