rtl/sva/kme_cur_buf_sva.sv
rtl/sva/kme_fetch_band_sva.sv
rtl/sva/kme_fetch_sva.sv
rtl/sva/kme_job_ctrl_sva.sv
rtl/sva/kme_window_sva.sv
rtl/sva/kme_fetch_ar_sva.sv
rtl/sva/kme_fetch_cur_sva.sv
rtl/sva/kme_frac_regs_sva.sv
rtl/sva/kme_frac_input_sva.sv
rtl/sva/kme_frac_seq_sva.sv
rtl/sva/kme_frac_interp_sva.sv
rtl/sva/kme_frac_satd_sva.sv
rtl/sva/kme_frac_lane_sva.sv
rtl/sva/kme_frac_bi_sva.sv
rtl/sva/kme_frac_results_sva.sv
rtl/sva/kme_frac_top_sva.sv
rtl/sva/kme_frac_bound_sva.sv
