# =============================================================================
# frac_input_wait.sby : record input latency proof
# =============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 20
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --blackboxed-module fakeram7_128x64 --top fv_frac_input_wait frac_input_wait.sv kme_frac_input.v kme_ram_sp.v fakeram7_128x64.v
hierarchy -top fv_frac_input_wait
cutpoint -blackbox
prep -flatten -top fv_frac_input_wait
opt -fast

[files]
../../../rtl/include/kme_defs.vh
../../../rtl/include/kme_frac_defs.vh
../../../rtl/kme_frac_input.v
../../../rtl/kme_ram_sp.v
../../../rtl/macros/fakeram7_128x64.v
frac_input_wait.sv
