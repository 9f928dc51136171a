[options]
mode cover
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -I. ez_fifo.v ez_dma_wr_client.v ez_dma_wr_client_fv.sv --top ez_dma_wr_client_fv
prep -top ez_dma_wr_client_fv

[files]
../rtl/ez_defs.vh
../rtl/ez_fifo.v
../rtl/ez_dma_wr_client.v
ez_dma_wr_client_fv.sv
