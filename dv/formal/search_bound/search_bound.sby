# =============================================================================
# search_bound.sby : search completion bound proof
# =============================================================================
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --blackboxed-module kme_sad_array --blackboxed-module kme_search_dispatch --blackboxed-module kme_search_ctu --blackboxed-module kme_search_ctx_pred --blackboxed-module kme_search_visited --top search_bound kme_sad_array.v kme_reuse.v kme_search_vcost.v kme_search_visited.v kme_search_ctu.v kme_search_dispatch.v kme_search_ctx_pred.v kme_search_ctx_geom.v kme_search_ctx.v kme_search_issue.v kme_search.v search_bound.sv
hierarchy -top search_bound
cutpoint -blackbox
prep -top search_bound

[files]
../../../rtl/include/kme_defs.vh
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
../../../rtl/kme_search.v
search_bound.sv
