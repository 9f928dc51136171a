rtl/chk/ez_axis_in_chk.sv
rtl/chk/ez_bin_bundle_chk.sv
rtl/chk/ez_cabac_top_cover.sv
rtl/chk/ez_cavlc_enc_chk.sv
rtl/chk/ez_cavlc_dec_chk.sv
rtl/chk/ez_ctx_mem_chk.sv
rtl/chk/ez_dec_cabac_chk.sv
rtl/chk/ez_dec_front_chk.sv
rtl/chk/ez_dec_rec_chk.sv
rtl/chk/ez_dma_chk.sv
rtl/chk/ez_dma_rd_chk.sv
rtl/chk/ez_dma_wr_chk.sv
rtl/chk/ez_enc_bae_chk.sv
rtl/chk/ez_enc_bin_chk.sv
rtl/chk/ez_enc_rec_chk.sv
rtl/chk/ez_fifo_chk.sv
rtl/chk/ez_hs_chk.sv
rtl/chk/ez_nbr_store_chk.sv
rtl/chk/ez_packer_chk.sv
rtl/chk/ez_rate_est_chk.sv
rtl/chk/ez_axil_write_tap.sv
rtl/chk/ez_sched_chk.sv
rtl/chk/ez_sched_order_chk.sv
rtl/chk/ez_sched_arb_chk.sv
rtl/chk/ez_axis_in_order_chk.sv
rtl/chk/ez_sched_engine_order_chk.sv
rtl/chk/ez_rate_end_chk.sv
