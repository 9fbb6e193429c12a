# Tahiti-RMA layout constraints of a unit

# Times are in picoseconds and loads in femtofarads. The port budgets are
# those of synthesis, each given as a latest and an earliest arrival.

set clock_port clk_i
set reset_port rst_ni
set clock_period 2500.0

# Port budgets
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 20.0
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min -20.0

# Clocks
# The ports are timed against a virtual clock of the same period. The
# registers at the far side of each port sit on the block's clock tree, so
# the router gives this clock the arrival of the unit's own tree as source
# latency, and the ports keep their budgets after the tree is built.
create_clock -name clk -period $clock_period [get_ports $clock_port]
create_clock -name clk_ports -period $clock_period

# Inputs
# The reset of a unit comes from the block's reset synchronizer, a register
# on the same clock, so it takes the budgets of a data input.
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk_ports -max $input_delay_max $inputs
set_input_delay -clock clk_ports -min $input_delay_min $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# Outputs
set_output_delay -clock clk_ports -max $output_delay_max [all_outputs]
set_output_delay -clock clk_ports -min $output_delay_min [all_outputs]
set_load 2.0 [all_outputs]

# Reset pins
# The reset is one unbuffered net until placement, so recovery and removal
# are left out until then. The floorplan step removes this exception.
set_false_path -to [all_registers -async_pins]
