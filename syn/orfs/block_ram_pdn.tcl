# Block power grid of a unit placed as a macro, with its RAM macros
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# RAM macros, upright and turned
# The block grid's own M5 straps cross the RAM macros and take their M4
# power pins, as the macro grids of the platform's flat grid do.
define_pdn_grid -name {ram_upright} -voltage_domains {CORE} -macro \
  -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {ram_upright} -layers {M4 M5}

define_pdn_grid -name {ram_turned} -voltage_domains {CORE} -macro \
  -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0} -default
add_pdn_connect -grid {ram_turned} -layers {M4 M5}
