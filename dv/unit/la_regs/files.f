+incdir+rtl/include
-f rtl/kme_la.f
-f rtl/kme_la_sva.f
dv/unit/la_regs/tb_la_regs.sv
