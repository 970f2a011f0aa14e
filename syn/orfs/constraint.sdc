# One 384 MHz clock for every unit of the block, in ASAP7 units (ps, fF)
current_design $::env(DESIGN_NAME)

set clk_period 2604
create_clock -name core_clock -period $clk_period [get_ports clk]

# Port budget
# Until clock tree synthesis the delays count from the ideal clock edge. The
# far side of a port sits on the same balanced tree as the unit's own flops,
# so once the tree is built the clock tree hook (port_reference.tcl) gives
# every delay a reference pin, the unit's clock sink with the least
# insertion, and each corner then counts the delays from that sink's
# propagated arrival. The hook must run before the hold repair of clock tree
# synthesis, so the config skips the stock repair and the hook runs the same
# repair itself after setting the reference. The written SDC of every later
# stage keeps the reference.
source [file join $::env(GSIC_ORFS_DIR) port_delays.tcl]
gsic_port_delays

# Port drive and load
set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
