[options]
mode cover
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I. ez_fifo.v ez_sched_engine.v ez_sched_engine_fv.sv --top ez_sched_engine_fv -G DECODE=1
prep -top ez_sched_engine_fv

[files]
../rtl/ez_defs.vh
../rtl/ez_fifo.v
../rtl/ez_sched_engine.v
ez_sched_engine_fv.sv
