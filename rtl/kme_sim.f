+incdir+rtl/include
-f rtl/kme_macros.f
-f rtl/kme.f
-f rtl/kme_sva.f
