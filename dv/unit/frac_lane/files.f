+incdir+rtl/include
rtl/kme_frac_interp_fir.v
rtl/kme_frac_interp.v
rtl/kme_frac_hadamard8.v
rtl/kme_frac_satd.v
rtl/kme_frac_lane.v
rtl/sva/kme_frac_interp_sva.sv
rtl/sva/kme_frac_satd_sva.sv
rtl/sva/kme_frac_lane_sva.sv
dv/unit/frac_lane/tb_frac_lane.sv
