[options]
mode prove

[engines]
abc pdr

[script]
read_slang ez_rr_arb.v ez_sched_arb.v ez_sched_arb_fv.sv --top ez_sched_arb_fv
prep -top ez_sched_arb_fv

[files]
../rtl/ez_rr_arb.v
../rtl/ez_sched_arb.v
ez_sched_arb_fv.sv
