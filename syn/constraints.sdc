# 480 MHz core clock, ASAP7 time unit is the picosecond
set clock_period 2083
set io_max 700
set io_min 40

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Every port but the clock
set timed_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $io_max -clock clk $timed_inputs
set_input_delay -min $io_min -clock clk $timed_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Reset untimed before the clock tree
# The synchronous reset reaches every register and is only buffered during placement, so timing it
# earlier would size the whole design around one unbuffered net. The layout removes this exception
# once the clock tree is built, and the reset is timed from then on with the delays above.
set_false_path -from [get_ports aresetn]
