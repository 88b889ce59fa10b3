[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -I . ring_hazard.sv kme_window.v kme_window_guard.v kme_window_align.v kme_ram_sp.v fakeram7_64x256.v --top fv_ring_hazard
prep -flatten -top fv_ring_hazard
memory_map
opt -fast

[files]
../../../rtl/include/kme_defs.vh
../../../rtl/kme_window.v
../../../rtl/kme_window_guard.v
../../../rtl/kme_window_align.v
../../../rtl/kme_ram_sp.v
../../../rtl/macros/fakeram7_64x256.v
ring_hazard.sv
