# Bounded: 11 steps from reset. The 256-entry packet buffer and the 16-beat
# scoreboard keep the full proof from converging.
[options]
mode bmc
depth 11

[engines]
abc bmc3

[script]
read_slang -I. ez_fifo.v ez_ram_1r1w_low_fv.sv ez_axis_in.v ez_axis_in_fv.sv --top ez_axis_in_fv
prep -top ez_axis_in_fv

[files]
../rtl/ez_defs.vh
../rtl/ez_fifo.v
ez_ram_1r1w_low_fv.sv
../rtl/ez_axis_in.v
ez_axis_in_fv.sv
