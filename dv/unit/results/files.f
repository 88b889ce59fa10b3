+incdir+rtl/include
rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_128x64.v
rtl/kme_ram_sp.v
rtl/kme_results_store.v
rtl/kme_results.v
rtl/sva/kme_results_sva.sv
rtl/sva/kme_results_store_sva.sv
dv/unit/results/tb_results.sv
