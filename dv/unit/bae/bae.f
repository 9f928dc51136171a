-Irtl
rtl/ez_skid.v
rtl/ez_rlps_rom.v
rtl/ez_trans_lps_rom.v
rtl/ez_bae_ctx.v
rtl/ez_bae_range.v
rtl/ez_bae_low.v
rtl/ez_bae_carry.v
rtl/ez_enc_bae.v
rtl/ez_ctx_init_rom.v
rtl/ez_ctx_init.v
rtl/ez_ctx_mem.v
rtl/ez_rate_cost_rom.v
rtl/ez_rate_est.v
rtl/chk/ez_hs_chk.sv
rtl/chk/ez_enc_bae_chk.sv
rtl/chk/ez_ctx_mem_chk.sv
rtl/chk/ez_rate_est_chk.sv
dv/unit/bae/tb_bae.sv
