--timescale 1ns/1ps
+incdir+rtl
+incdir+dv/model
+incdir+dv/tb
-f dv/gate/chk.f
dv/tb/ez_ctl_if.sv
dv/tb/ez_axi_if.sv
dv/tb/ez_axil_if.sv
dv/tb/ez_axis_if.sv
dv/tb/ez_rate_if.sv
dv/tb/ez_tb_pkg.sv
dv/tb/tb_top.sv
