+incdir+rtl/include
rtl/kme_ram_sp.v
rtl/kme_window_guard.v
rtl/kme_window_align.v
rtl/kme_window.v
rtl/kme_cur_buf.v
rtl/kme_ctu_walk.v
rtl/kme_job_ctrl.v
rtl/kme_fetch_span.v
rtl/kme_fetch_ar.v
rtl/kme_fetch_band.v
rtl/kme_fetch_cur.v
rtl/kme_fetch_lowcur.v
rtl/kme_fetch_reduce.v
rtl/kme_fetch_cur_path.v
rtl/kme_fetch_rd.v
rtl/kme_fetch_read.v
rtl/kme_fetch_field.v
rtl/kme_fetch.v
rtl/kme_frac_regs.v
rtl/kme_frac_input.v
rtl/kme_frac_seq_geom.v
rtl/kme_frac_seq_issue.v
rtl/kme_frac_seq.v
rtl/kme_frac_interp_fir.v
rtl/kme_frac_interp.v
rtl/kme_frac_hadamard8.v
rtl/kme_frac_satd.v
rtl/kme_frac_lane.v
rtl/kme_frac_bi.v
rtl/kme_frac_results.v
rtl/kme_frac_top.v
