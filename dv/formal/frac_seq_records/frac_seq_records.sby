# =============================================================================
# frac_seq_records.sby : sequencer record order proof
# =============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 32
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -I . frac_seq_records.sv kme_frac_seq.v kme_frac_seq_issue.v kme_frac_seq_geom.v --top fv_frac_seq_records
opt_clean
# The tile grid of a block is left free, so that blocks of one tile bring the
# records within the depth. Every grid that the geometry forms is one of the
# free values.
cutpoint w:u_seq.geo_col_last w:u_seq.geo_row_last
prep -flatten -top fv_frac_seq_records
memory_map
opt -fast

[files]
../../../rtl/include/kme_defs.vh
../../../rtl/include/kme_frac_defs.vh
../../../rtl/kme_frac_seq.v
../../../rtl/kme_frac_seq_issue.v
../../../rtl/kme_frac_seq_geom.v
frac_seq_records.sv
