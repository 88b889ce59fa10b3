+incdir+rtl/include
rtl/kme_la_regs_check.v
rtl/kme_la_regs_param.v
rtl/kme_la_regs.v
