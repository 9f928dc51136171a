read_verilog -I . gold.v
rename ez_dma_rd_buf gold
read_verilog -I . gate.v
rename ez_dma_rd_buf gate
read_verilog -I . ez_ram_1r1w.v
hierarchy
proc
memory
expose -evert gold/t:$paramod* gold/t:ez_* gate/t:$paramod* gate/t:ez_*
opt_clean

# Registers are matched by name, so a reset value that differs fails the proof.
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
