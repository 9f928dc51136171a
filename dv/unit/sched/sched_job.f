-f dv/unit/sched/sched.f
rtl/chk/ez_sched_order_chk.sv
rtl/chk/ez_sched_job_chk.sv
