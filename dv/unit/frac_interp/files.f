+incdir+rtl/include
rtl/kme_frac_interp_fir.v
rtl/kme_frac_interp.v
rtl/sva/kme_frac_interp_sva.sv
dv/unit/frac_interp/tb_frac_interp.sv
