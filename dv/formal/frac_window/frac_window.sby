# =============================================================================
# frac_window.sby : sequencer window read and release proof
# =============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 32

[engines]
smtbmc bitwuzla

[script]
read_slang -I . frac_window.sv kme_frac_seq.v kme_frac_seq_issue.v kme_frac_seq_geom.v --top fv_frac_window
opt_clean
# The tile grid of a block is left free, so that a block of one tile can close
# a CTU within the cover depth. Every grid that the geometry forms is one of the
# free values, so the proof still holds for the unchanged sequencer.
cutpoint w:u_seq.geo_col_last w:u_seq.geo_row_last
prep -flatten -top fv_frac_window
memory_map
opt -fast

[files]
../../../rtl/include/kme_defs.vh
../../../rtl/include/kme_frac_defs.vh
../../../rtl/kme_frac_seq.v
../../../rtl/kme_frac_seq_issue.v
../../../rtl/kme_frac_seq_geom.v
frac_window.sv
