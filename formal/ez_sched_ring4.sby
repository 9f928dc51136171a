# Bounded: 31 steps from reset. Two queues on 4-entry descriptor rings and
# 4-entry completion rings, both engines. A step past 31 takes minutes.
[options]
mode bmc
depth 31

[engines]
abc bmc3

[script]
read_slang -I. -D EZ_FV_DESC_LOG2=2 -D EZ_FV_CPL_LOG2=2 ez_fifo.v ez_rr_arb.v ez_ram_1r1w_free_fv.sv ez_sched_regs_fv.sv ez_sched_arb.v ez_head_cache.v ez_sched_queues.v ez_sched_loader.v ez_sched_engine.v ez_sched_hdr.v ez_sched_cpl.v ez_sched.v ez_sched_fv.sv --top ez_sched_fv
prep -top ez_sched_fv
flatten
techmap
opt -fast
setundef -undriven -anyseq

[files]
../rtl/ez_defs.vh
../rtl/ez_fifo.v
../rtl/ez_rr_arb.v
ez_ram_1r1w_free_fv.sv
ez_sched_regs_fv.sv
../rtl/ez_sched_arb.v
../rtl/ez_head_cache.v
../rtl/ez_sched_queues.v
../rtl/ez_sched_loader.v
../rtl/ez_sched_engine.v
../rtl/ez_sched_hdr.v
../rtl/ez_sched_cpl.v
../rtl/ez_sched.v
ez_sched_fv.sv
