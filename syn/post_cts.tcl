# Time the reset from the clock tree on
# The constraints leave the reset untimed until its buffer tree exists. From here it takes the input
# delays of the data ports, read from the constraints file so that they are given in one place.
# The flow clears SDC_FILE before this step, so the file is found beside this one.
set constraints_file [file join [file dirname [info script]] constraints.sdc]
set constraints [open $constraints_file]
set text [read $constraints]
close $constraints

# Only the budget's own settings are evaluated, in an interpreter of their own.
set budget [interp create -safe]
foreach name {clock_period io_fraction io_max clock_to_q_min} {
  if {![regexp -line "^set $name\\s.*$" $text line]} {
    error "no $name in $constraints_file"
  }
  $budget eval $line
}
set launch_max [$budget eval {set io_max}]
set launch_min [$budget eval {set clock_to_q_min}]
interp delete $budget

# Earliest register
# Both input delays of every input, the reset included, move to the register that the tree now
# reaches first at either corner. Hold then takes no input to change later than the earliest launch
# of a neighbor, and setup from a port gains no more than the skew of this unit's own tree.
set earliest ""
set earliest_arrival ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![string match */CLK [get_full_name $pin]]} continue
  set arrival [get_property $pin arrival_min_rise]
  if {![string is double -strict $arrival]} {
    error "no clock arrival at [get_full_name $pin]"
  }
  if {$earliest eq "" || $arrival < $earliest_arrival} {
    set earliest $pin
    set earliest_arrival $arrival
  }
}
if {$earliest eq ""} {
  error "no register clock pin for the input delays"
}
puts "input delays from [get_full_name $earliest], clock at $earliest_arrival"

set inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $launch_max -clock clk -reference_pin $earliest $inputs
set_input_delay -min $launch_min -clock clk -reference_pin $earliest $inputs
