# =============================================================================
# search_contexts.sby : context hand-over and report proof
# =============================================================================
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I . --blackboxed-module kme_sad_array --top search_contexts kme_sad_array.v kme_reuse.v kme_search_vcost.v kme_search_visited.v kme_search_ctu.v kme_search_dispatch.v kme_search_ctx_pred.v kme_search_ctx_geom.v kme_search_ctx.v kme_search_issue.v kme_search_query.v kme_search_cur.v kme_search_finish.v kme_search.v search_contexts.sv
hierarchy -top search_contexts
cutpoint -blackbox
prep -top search_contexts

[files]
../../../rtl/include/kme_defs.vh
../../../rtl/include/kme_search_rr_pick.vh
../../../rtl/include/kme_search_encode.vh
../../../rtl/kme_sad_array.v
../../../rtl/kme_reuse.v
../../../rtl/kme_search_vcost.v
../../../rtl/kme_search_visited.v
../../../rtl/kme_search_ctu.v
../../../rtl/kme_search_dispatch.v
../../../rtl/kme_search_ctx_pred.v
../../../rtl/kme_search_ctx_geom.v
../../../rtl/kme_search_ctx.v
../../../rtl/kme_search_issue.v
../../../rtl/kme_search_query.v
../../../rtl/kme_search_cur.v
../../../rtl/kme_search_finish.v
../../../rtl/kme_search.v
search_contexts.sv
