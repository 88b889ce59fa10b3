rtl/sva/kme_la_regs_sva.sv
rtl/sva/kme_la_results_sva.sv
rtl/sva/kme_la_write_sva.sv
rtl/sva/kme_la_intra_sva.sv
