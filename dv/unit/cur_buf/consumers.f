+incdir+rtl/include
rtl/macros/fakeram7_64x256.v
rtl/kme_ram_sp.v
rtl/kme_cur_buf.v
rtl/sva/kme_cur_buf_sva.sv
dv/unit/cur_buf/tb_cur_buf_consumers.sv
