-Irtl
rtl/ez_rate_cost_rom.v
rtl/ez_rate_est.v
rtl/chk/ez_rate_est_chk.sv
dv/unit/rate/tb_rate_wide.sv
