-Irtl
+incdir+dv/unit
+incdir+dv/model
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
rtl/ez_ram_1r1w.v
rtl/ez_ram_sp.v
dv/macros/fakeregfile_128x64.v
dv/macros/fakeram_256x128.v
dv/macros/fakeram7_256x256.v
rtl/chk/ez_hs_chk.sv
rtl/chk/ez_nbr_store_chk.sv
rtl/chk/ez_cavlc_dec_chk.sv
dv/unit/cavlc_dec/tb_cavlc_dec.sv
