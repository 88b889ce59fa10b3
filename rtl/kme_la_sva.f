rtl/sva/kme_cur_buf_sva.sv
rtl/sva/kme_window_sva.sv
rtl/sva/kme_job_ctrl_sva.sv
rtl/sva/kme_la_regs_sva.sv
rtl/sva/kme_fetch_ar_sva.sv
rtl/sva/kme_fetch_band_sva.sv
rtl/sva/kme_fetch_cur_sva.sv
rtl/sva/kme_fetch_reduce_sva.sv
rtl/sva/kme_fetch_sva.sv
rtl/sva/kme_sad_array_sva.sv
rtl/sva/kme_reuse_sva.sv
rtl/sva/kme_search_ctu_sva.sv
rtl/sva/kme_search_dispatch_sva.sv
rtl/sva/kme_search_ctx_sva.sv
rtl/sva/kme_search_issue_sva.sv
rtl/sva/kme_search_sva.sv
rtl/sva/kme_pred_sva.sv
rtl/sva/kme_la_intra_sva.sv
rtl/sva/kme_la_results_sva.sv
rtl/sva/kme_la_write_sva.sv
rtl/sva/kme_la_top_sva.sv
