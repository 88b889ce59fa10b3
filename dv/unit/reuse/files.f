+incdir+rtl/include
rtl/kme_reuse.v
rtl/sva/kme_reuse_sva.sv
dv/unit/reuse/tb_reuse.sv
