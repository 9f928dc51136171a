# 480 MHz core clock, ASAP7 time unit is the picosecond
set clock_period 2083

# Port budget
# This file constrains the top and every unit laid out on its own. A unit's ports are nets inside
# the chip, so the far side of each port is given a third of the period and the block keeps the
# rest. The two sides of a path between units then add up to more than one period, so such a path
# is timed only by the synthesis of the whole design, never by a unit's layout.
set io_fraction 0.333
set io_max [expr {round($io_fraction * $clock_period)}]
set io_min 40

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports only
# The reset fans out to every register and is not buffered before placement, so it is left
# untimed here. The layout times it with the same delays once the clock tree is built.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports aresetn]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]
