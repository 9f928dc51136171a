-Irtl
+incdir+dv/unit
rtl/ez_skid.v
rtl/ez_packer.v
rtl/ez_packer_ep.v
rtl/ez_packer_out.v
rtl/chk/ez_hs_chk.sv
rtl/chk/ez_packer_chk.sv
dv/unit/packer/tb_packer.sv
