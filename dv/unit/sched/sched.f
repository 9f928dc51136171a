--timescale 1ns/1ps
-Irtl
-f dv/macros/macros.f
rtl/ez_fifo.v
rtl/ez_rr_arb.v
rtl/ez_ram_1r1w.v
rtl/ez_sched_regs.v
rtl/ez_sched_arb.v
rtl/ez_head_cache.v
rtl/ez_sched_queues.v
rtl/ez_sched_loader.v
rtl/ez_sched_engine.v
rtl/ez_sched_hdr.v
rtl/ez_sched_cpl.v
rtl/ez_sched.v
rtl/ez_axis_in.v
rtl/chk/ez_hs_chk.sv
rtl/chk/ez_fifo_chk.sv
rtl/chk/ez_axil_write_tap.sv
rtl/chk/ez_sched_chk.sv
rtl/chk/ez_axis_in_chk.sv
dv/unit/sched/tb_sched.sv
