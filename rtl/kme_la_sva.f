rtl/sva/kme_la_regs_sva.sv
rtl/sva/kme_fetch_reduce_sva.sv
