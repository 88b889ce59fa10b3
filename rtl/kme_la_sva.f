rtl/sva/kme_la_regs_sva.sv
