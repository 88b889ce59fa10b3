+incdir+rtl/include
rtl/kme_regs.v
rtl/sva/kme_regs_sva.sv
dv/unit/regs/tb_regs.sv
