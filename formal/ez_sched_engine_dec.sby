# Bounded: 12 steps from reset.
[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -I. ez_fifo.v ez_sched_engine.v ez_sched_engine_fv.sv --top ez_sched_engine_fv -G DECODE=1
prep -top ez_sched_engine_fv

[files]
../rtl/ez_defs.vh
../rtl/ez_fifo.v
../rtl/ez_sched_engine.v
ez_sched_engine_fv.sv
