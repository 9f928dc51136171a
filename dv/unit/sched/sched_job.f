-f dv/unit/sched/sched.f
rtl/chk/ez_sched_job_chk.sv
