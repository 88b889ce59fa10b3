+incdir+rtl/include
rtl/kme_frac_hadamard8.v
rtl/kme_frac_satd.v
rtl/kme_frac_bi.v
rtl/sva/kme_frac_satd_sva.sv
rtl/sva/kme_frac_bi_sva.sv
dv/unit/frac_bi/tb_frac_bi.sv
