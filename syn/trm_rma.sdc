# Tahiti-RMA timing constraints

# Times are in picoseconds and loads in femtofarads, the units of the ASAP7
# libraries. The same file serves the block and every unit synthesized alone.

set clock_port clk_i
set reset_port rst_ni
set clock_period 2500.0

# Port budgets
# A neighbor launches from a register and may add its own output logic and a
# wire, and it needs time for its input logic and setup, so 30% of the period
# is given away on each side of every port.
set input_delay_max [expr {0.30 * $clock_period}]
set output_delay_max [expr {0.30 * $clock_period}]

# The earliest input is a neighbor's register with no logic behind it, whose
# clock-to-output is about 20 ps at the fast corner.
set input_delay_min 20.0

# A neighbor may capture straight into a register, whose hold time at the fast
# corner is taken as 20 ps, so hold at the outputs needs that much margin.
set output_delay_min -20.0

# Clock
create_clock -name clk -period $clock_period [get_ports $clock_port]

# Inputs
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Outputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]
set_load 2.0 [all_outputs]

# Asynchronous reset
# The block reset asserts without a clock and its release passes a two-register
# synchronizer inside, so no path from the port is timed. Recovery and removal
# are timed from the synchronizer's second register through the reset tree to
# every reset pin. A unit synthesized alone takes its reset at this port, so
# its reset pins are timed only in the block and in layout.
set_false_path -from [get_ports $reset_port]
