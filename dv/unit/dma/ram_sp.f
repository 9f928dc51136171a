-Irtl
+incdir+dv/unit
rtl/ez_ram_sp.v
-f dv/macros/macros.f
dv/unit/dma/tb_ram_sp.sv
