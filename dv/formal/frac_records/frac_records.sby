# =============================================================================
# frac_records.sby : output record order and room proof
# =============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -I . frac_records.sv kme_frac_results.v --top fv_frac_records
prep -flatten -top fv_frac_records
opt -fast

[files]
../../../rtl/include/kme_defs.vh
../../../rtl/include/kme_frac_defs.vh
../../../rtl/kme_frac_results.v
frac_records.sv
