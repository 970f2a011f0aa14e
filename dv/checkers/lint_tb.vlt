`verilator_config
// Single-line waivers of the shared testbench files, each with its reason
// tb_rd shares the package and advances its cycle count from an always block.
lint_off -rule PROCASSINIT -file "*dv/tb/gsic_tb_pkg.sv" -lines 69

// Read only by the top-level testbench, so unused where tb_rd includes the package.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -lines 67
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -lines 74

// The package holds the classes it shares, so their names differ from the file's.
lint_off -rule DECLFILENAME -file "*dv/tb/gsic_tb_pkg.sv" -lines 189

// Setup fields read only through the handle from other modules, which
// the linter does not count as a use of a class member.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -lines 219
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -lines 220
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -lines 221
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -lines 222
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -lines 225
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -lines 228
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gsic_tb_pkg.sv" -lines 230
