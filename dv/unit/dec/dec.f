-Irtl
+incdir+dv/unit
rtl/ez_dec_cabac.v
rtl/ez_dec_edge.v
rtl/ez_dec_bad.v
rtl/ez_rlps_rom.v
rtl/ez_trans_lps_rom.v
rtl/ez_dec_block.v
rtl/ez_dec_inter.v
rtl/ez_inter_plan.v
rtl/ez_inter_part_blocks.v
rtl/ez_mvd_ctx_inc.v
rtl/ez_dec_inter_next.v
rtl/ez_dec_inter_step.v
rtl/ez_dec_mb_resid.v
rtl/ez_dec_mb_type.v
rtl/ez_dec_parse.v
rtl/ez_dec_parse_next.v
rtl/ez_dec_parse_request.v
rtl/ez_dec_parse_step.v
rtl/ez_dec_type_window.v
rtl/ez_dec_resid.v
rtl/ez_dec_resid_sig.v
rtl/ez_dec_resid_step.v
rtl/ez_dec_resid_request.v
rtl/ez_dec_resid_emit.v
rtl/ez_dec_resid_window.v
rtl/ez_dec_rec.v
rtl/ez_cavlc_dec.v
rtl/ez_cavlc_dec_bits.v
rtl/ez_cavlc_dec_cbp.v
rtl/ez_cavlc_dec_emit.v
rtl/ez_cavlc_dec_golomb.v
rtl/ez_cavlc_dec_nbr.v
rtl/ez_cavlc_dec_resid.v
rtl/ez_cavlc_dec_types.v
rtl/ez_cavlc_dec_vlc.v
rtl/ez_nbr_store.v
rtl/ez_fifo.v
rtl/ez_ram_1r1w.v
rtl/ez_ram_sp.v
rtl/ez_ctx_mem.v
rtl/ez_ctx_init.v
rtl/ez_ctx_init_rom.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeram_256x128.v
dv/macros/fakeram7_256x256.v
rtl/chk/ez_hs_chk.sv
rtl/chk/ez_dec_cabac_chk.sv
rtl/chk/ez_dec_rec_chk.sv
rtl/chk/ez_cavlc_dec_chk.sv
dv/unit/dec/tb_dec.sv
