# Bounded: 14 steps from reset. Like the read client, the full proof does
# not converge on the 29-bit and 32-bit counters.
[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -I. ez_fifo.v ez_dma_wr_client.v ez_dma_wr_client_fv.sv --top ez_dma_wr_client_fv
prep -top ez_dma_wr_client_fv

[files]
../rtl/ez_defs.vh
../rtl/ez_fifo.v
../rtl/ez_dma_wr_client.v
ez_dma_wr_client_fv.sv
