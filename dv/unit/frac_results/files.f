+incdir+rtl/include
rtl/kme_frac_results.v
rtl/sva/kme_frac_results_sva.sv
dv/formal/frac_records/frac_records_sva.sv
dv/unit/frac_results/tb_frac_results.sv
