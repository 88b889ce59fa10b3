+incdir+rtl/include
-f rtl/kme_macros.f
-f rtl/kme_frac.f
-f rtl/kme_frac_sva.f
