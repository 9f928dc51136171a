# Time the reset from the clock tree on
# The constraints leave the reset untimed until its buffer tree exists. From here it takes the input
# delays of the data ports, read from the constraints file so that they are given in one place.
# The flow clears SDC_FILE before this step, so the file is found beside this one.
set constraints_file [file join [file dirname [info script]] constraints.sdc]
set constraints [open $constraints_file]
set text [read $constraints]
close $constraints
if {![regexp -line {^set io_max\s+(\S+)} $text -> reset_max]
    || ![regexp -line {^set io_min\s+(\S+)} $text -> reset_min]} {
  error "no io_max or io_min in $constraints_file"
}
set_input_delay -max $reset_max -clock clk [get_ports aresetn]
set_input_delay -min $reset_min -clock clk [get_ports aresetn]
