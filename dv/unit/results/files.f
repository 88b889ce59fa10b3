+incdir+rtl/include
rtl/kme_results_store.v
rtl/kme_results.v
rtl/sva/kme_results_sva.sv
dv/unit/results/tb_results.sv
