# Time the reset from the clock tree on
# The constraints leave the reset untimed until its buffer tree exists. Removing the exception here
# puts the reset under the same input delays as every other port for repair, routing and sign-off.
unset_path_exceptions -from [get_ports aresetn]
