# Bounded: 16 steps from reset. Each step past 12 doubles the run time.
[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -I. ez_fifo.v ez_sched_cpl.v ez_sched_cpl_fv.sv --top ez_sched_cpl_fv
prep -top ez_sched_cpl_fv
flatten
techmap
opt -fast
setundef -undriven -anyseq

[files]
../rtl/ez_defs.vh
../rtl/ez_fifo.v
../rtl/ez_sched_cpl.v
ez_sched_cpl_fv.sv
