+incdir+rtl/include
-f rtl/kme_la.f
-f rtl/kme_la_sva.f
dv/unit/la_write/tb_la_write.sv
