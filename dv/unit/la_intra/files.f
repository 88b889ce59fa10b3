+incdir+rtl/include
+incdir+dv/la_model
+incdir+dv/model
-f rtl/kme_macros.f
-f rtl/kme_la.f
-f rtl/kme_la_sva.f
dv/unit/la_intra/tb_la_intra.sv
