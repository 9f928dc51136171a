# 480 MHz core clock, ASAP7 time unit is the picosecond
set clock_period 2083

# Port budget
# This file constrains the top and every unit laid out on its own. A unit's ports are nets inside
# the chip, so the far side of each port is given a third of the period and the block keeps the
# rest. The two sides of a path between units then add up to more than one period, so such a path
# is timed only by the synthesis of the whole design, never by a unit's layout.
set io_fraction 0.333
set io_max [expr {round($io_fraction * $clock_period)}]

# Input launch
# An input is driven by a register of the neighboring unit, on the same clock tree as the registers
# here, so it launches when the clock reaches that register. Both input delays are given from the
# clock pin of one of this unit's own registers, so that the launch follows the unit's tree at
# each corner, for setup as well as for hold. From the ideal edge, a setup check from a port would
# gain the capture register's whole insertion delay (about 390 ps at WC in the DMA). The minimum
# is that register's clock-to-Q, the fastest arc of DFFHQNx1 at BC (32.2 ps, 5 ps clock slew into
# 0.72 fF), and the maximum is the port budget. The layout moves the reference to the register
# that the tree reaches first, once the tree is built.
set clock_to_q_min 32
set launch_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set name [get_full_name $pin]
  if {[string match */CLK $name]} { lappend launch_pins $name }
}
set launch_reference [lindex [lsort $launch_pins] 0]

# An output feeds a register of the neighboring unit, whose hold is timed there from its own inputs.
set output_min 40

create_clock -name clk -period $clock_period [get_ports clk]

# Uncertainty
# Setup keeps 50 ps for jitter and the tree's estimate. Hold compares launch and capture on the
# same clock edge, so jitter drops out and 20 ps is kept for the skew that the estimate misses.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Data ports only
# The reset fans out to every register and is not buffered before placement, so it is left
# untimed here. The layout times it with the same delays once the clock tree is built.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports aresetn]]
set_input_delay -max $io_max -clock clk -reference_pin [get_pins $launch_reference] $data_inputs
set_input_delay -min $clock_to_q_min -clock clk -reference_pin [get_pins $launch_reference] $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
