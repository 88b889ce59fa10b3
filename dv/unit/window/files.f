+incdir+rtl/include
rtl/macros/fakeram7_64x256.v
rtl/kme_ram_sp.v
rtl/kme_window_guard.v
rtl/kme_window_align.v
rtl/kme_window.v
rtl/sva/kme_window_sva.sv
dv/unit/window/tb_window.sv
