read_verilog -I . gold.v
rename ez_dec_resid_window gold
read_verilog -I . gate.v
rename ez_dec_resid_window gate
hierarchy
proc
memory
opt_clean

# The changed line only feeds constants of the slot map, so the two netlists
# should agree register for register.
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
