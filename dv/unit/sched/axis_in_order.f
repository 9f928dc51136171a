-f dv/unit/sched/axis_in.f
rtl/chk/ez_axis_in_order_chk.sv
