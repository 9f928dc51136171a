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
foreach name {clock_period io_fraction io_max clock_insertion_min clock_to_q_min io_min} {
  if {![regexp -line "^set $name\\s.*$" $text line]} {
    error "no $name in $constraints_file"
  }
  $budget eval $line
}
set reset_max [$budget eval {set io_max}]
set reset_min [$budget eval {set io_min}]
interp delete $budget
set_input_delay -max $reset_max -clock clk [get_ports aresetn]
set_input_delay -min $reset_min -clock clk [get_ports aresetn]
