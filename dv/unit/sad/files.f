+incdir+rtl/include
rtl/kme_sad_array.v
rtl/sva/kme_sad_array_sva.sv
dv/unit/sad/tb_sad.sv
