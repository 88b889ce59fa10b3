+incdir+rtl/include
rtl/kme_sad_array.v
rtl/kme_reuse.v
rtl/kme_search_vcost.v
rtl/kme_search_visited.v
rtl/kme_search_ctx_pred.v
rtl/kme_search_ctx_geom.v
rtl/kme_search_ctx.v
rtl/kme_search_issue.v
rtl/kme_search_ctu.v
rtl/kme_search_dispatch.v
rtl/kme_search_query.v
rtl/kme_search_cur.v
rtl/kme_search_finish.v
rtl/kme_search.v
rtl/sva/kme_search_sva.sv
rtl/sva/kme_search_ctx_sva.sv
rtl/sva/kme_search_ctu_sva.sv
rtl/sva/kme_search_dispatch_sva.sv
rtl/sva/kme_search_issue_sva.sv
dv/unit/search/tb_search_pkg.sv
dv/unit/search/tb_search_win.sv
dv/unit/search/tb_search.sv
