# One 384 MHz clock for every unit of the block, in ASAP7 units (ps, fF)
current_design $::env(DESIGN_NAME)

set clock_period 2604
create_clock -name core_clock -period $clock_period [get_ports clk]

# Port budget
# A unit port faces another unit's flops through a little logic and wire, so
# we give the far side 30% of the period on max paths. The min values model a
# flop driving the port directly, for hold.
set input_max [expr {0.30 * $clock_period}]
set input_min 40
set output_max [expr {0.30 * $clock_period}]
set output_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_max -clock core_clock $data_inputs
set_input_delay -min $input_min -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]
