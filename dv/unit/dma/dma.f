-Irtl
rtl/ez_fifo.v
rtl/ez_skid.v
rtl/ez_rr_arb.v
rtl/ez_ram_1r1w.v
rtl/ez_dma_rd_buf.v
rtl/ez_dma_rd_client.v
rtl/ez_dma_wr_client.v
rtl/ez_dma.v
rtl/chk/ez_hs_chk.sv
rtl/chk/ez_fifo_chk.sv
rtl/chk/ez_dma_chk.sv
rtl/chk/ez_dma_rd_chk.sv
rtl/chk/ez_dma_wr_chk.sv
-f dv/macros/macros.f
dv/unit/dma/tb_dma.sv
