+incdir+rtl/include
rtl/kme_ram_sp.v
rtl/macros/fakeram7_64x256.v
rtl/kme_ctu_walk.v
rtl/kme_fetch_band.v
rtl/kme_fetch_cur.v
rtl/kme_fetch_lowcur.v
rtl/kme_fetch_reduce.v
rtl/kme_fetch_cur_path.v
rtl/kme_fetch_span.v
rtl/kme_fetch_ar.v
rtl/kme_fetch_rd.v
rtl/kme_fetch_read.v
rtl/kme_fetch_field.v
rtl/kme_fetch.v
rtl/sva/kme_fetch_sva.sv
rtl/sva/kme_fetch_band_sva.sv
rtl/sva/kme_fetch_ar_sva.sv
rtl/sva/kme_fetch_cur_sva.sv
rtl/sva/kme_fetch_reduce_sva.sv
dv/unit/fetch/tb_fetch_pkg.sv
dv/unit/fetch_reduce/tb_fetch_reduce_pkg.sv
dv/unit/fetch_reduce/tb_fetch_reduce_axi.sv
dv/unit/fetch/tb_fetch_win.sv
dv/unit/fetch_reduce/tb_fetch_reduce_cb.sv
dv/unit/fetch/tb_fetch_search.sv
dv/unit/fetch_reduce/tb_fetch_reduce.sv
