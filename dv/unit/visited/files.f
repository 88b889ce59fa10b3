+incdir+rtl/include
rtl/kme_search_visited.v
dv/unit/visited/tb_visited.sv
