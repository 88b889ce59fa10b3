+incdir+rtl/include
rtl/macros/fakeram7_64x256.v
rtl/kme_ram_sp.v
dv/unit/window/tb_ram_sp.sv
