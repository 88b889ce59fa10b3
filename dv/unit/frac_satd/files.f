+incdir+rtl/include
rtl/kme_frac_hadamard8.v
rtl/kme_frac_satd.v
rtl/sva/kme_frac_satd_sva.sv
dv/unit/frac_satd/tb_frac_satd.sv
