+incdir+rtl/include
rtl/kme_frac_regs.v
rtl/sva/kme_frac_regs_sva.sv
dv/unit/frac_regs/tb_frac_regs.sv
