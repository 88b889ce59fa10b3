+incdir+rtl/include
rtl/kme_search_dispatch.v
rtl/sva/kme_search_dispatch_sva.sv
dv/unit/dispatch/tb_dispatch.sv
