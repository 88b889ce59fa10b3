# =============================================================================
# frac_bound.sby : sequencer completion bound proof
# =============================================================================
[tasks]
two_state
two_bound
one_state
one_bound
two_cover
one_cover

[options]
two_state: mode prove
two_state: depth 10
two_bound: mode prove
two_bound: depth 2
one_state: mode prove
one_state: depth 10
one_bound: mode prove
one_bound: depth 2
two_cover: mode cover
two_cover: depth 70
one_cover: mode cover
one_cover: depth 56
vcd_sim on

[engines]
two_state: smtbmc bitwuzla
two_bound: smtbmc bitwuzla
one_state: smtbmc bitwuzla
one_bound: smtbmc bitwuzla
two_cover: smtbmc yices
one_cover: smtbmc yices

[script]
two_state: read_slang -I . -D STATE_ONLY -G TWO=1 frac_bound.sv kme_frac_seq.v kme_frac_seq_issue.v kme_frac_seq_geom.v kme_frac_results.v --top fv_frac_bound
two_bound: read_slang -I . -D BOUND_ONLY -G TWO=1 frac_bound.sv kme_frac_seq.v kme_frac_seq_issue.v kme_frac_seq_geom.v kme_frac_results.v --top fv_frac_bound
one_state: read_slang -I . -D STATE_ONLY -G TWO=0 frac_bound.sv kme_frac_seq.v kme_frac_seq_issue.v kme_frac_seq_geom.v kme_frac_results.v --top fv_frac_bound
one_bound: read_slang -I . -D BOUND_ONLY -G TWO=0 frac_bound.sv kme_frac_seq.v kme_frac_seq_issue.v kme_frac_seq_geom.v kme_frac_results.v --top fv_frac_bound
two_cover: read_slang -I . -D STATE_ONLY -D COVER_ENV -G TWO=1 frac_bound.sv kme_frac_seq.v kme_frac_seq_issue.v kme_frac_seq_geom.v kme_frac_results.v --top fv_frac_bound
one_cover: read_slang -I . -D STATE_ONLY -D COVER_ENV -G TWO=0 frac_bound.sv kme_frac_seq.v kme_frac_seq_issue.v kme_frac_seq_geom.v kme_frac_results.v --top fv_frac_bound
prep -flatten -top fv_frac_bound
memory_map
opt -fast

[files]
../../../rtl/include/kme_defs.vh
../../../rtl/include/kme_frac_defs.vh
../../../rtl/kme_frac_seq.v
../../../rtl/kme_frac_seq_issue.v
../../../rtl/kme_frac_seq_geom.v
../../../rtl/kme_frac_results.v
frac_bound.sv
