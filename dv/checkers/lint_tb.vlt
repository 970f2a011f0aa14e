`verilator_config
// Waivers of the shared testbench files, one message each with its reason
// tb_rd shares the package and advances its cycle count from an always block.
lint_off -rule PROCASSINIT -file "*dv/tb/gsic_tb_pkg.sv" -match "Procedural assignment to declaration with initial value: 'cycle'"

// Read only by the top-level testbench, so unused where tb_rd includes the package.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'case_dir'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'doorbell_cycle'"

// The slave ignores bits 1:0 of AWADDR, so the AXI4-Lite write monitor keeps
// word offsets.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Bits of function variable are not used: 'address'*"

// The package holds the classes it shares, so their names differ from the file's.
lint_off -rule DECLFILENAME -file "*dv/tb/gsic_tb_pkg.sv" -match "Filename 'gsic_tb_pkg' does not match CLASS name: *"

// Setup fields read only through the handle from other modules, which
// the linter does not count as a use of a class member.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'num_ant'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'max_layers'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'seed'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'wr_latency'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'poison'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'irq_mode'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'held_b_percent'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'held_b_least'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -match "Signal is not used: 'held_b_most'"
