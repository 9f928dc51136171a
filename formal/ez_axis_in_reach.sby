[options]
mode cover
depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -I. ez_fifo.v ez_ram_1r1w_low_fv.sv ez_axis_in.v ez_axis_in_fv.sv --top ez_axis_in_fv
prep -top ez_axis_in_fv

[files]
../rtl/ez_defs.vh
../rtl/ez_fifo.v
ez_ram_1r1w_low_fv.sv
../rtl/ez_axis_in.v
ez_axis_in_fv.sv
