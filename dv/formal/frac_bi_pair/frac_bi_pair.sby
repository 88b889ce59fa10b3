# =============================================================================
# frac_bi_pair.sby : final pass pairing and bi result proof
# =============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 14
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top fv_frac_bi_pair frac_bi_pair.sv frac_bi_pair_interp.sv frac_bi_pair_satd.sv kme_frac_lane.v kme_frac_bi.v
prep -flatten -top fv_frac_bi_pair
memory_map
opt -fast

[files]
../../../rtl/include/kme_defs.vh
../../../rtl/include/kme_frac_defs.vh
../../../rtl/kme_frac_lane.v
../../../rtl/kme_frac_bi.v
frac_bi_pair.sv
frac_bi_pair_interp.sv
frac_bi_pair_satd.sv
