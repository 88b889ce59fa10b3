+incdir+rtl/include
-f rtl/kme_macros.f
-f rtl/kme_la.f
-f rtl/kme_la_sva.f
