+incdir+rtl/include
rtl/kme_ram_sp.v
rtl/kme_window_guard.v
rtl/kme_window_align.v
rtl/kme_window.v
rtl/kme_cur_buf.v
rtl/kme_ctu_walk.v
rtl/kme_regs.v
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
rtl/kme_sad_array.v
rtl/kme_reuse.v
rtl/kme_search_vcost.v
rtl/kme_search_visited.v
rtl/kme_search_ctu.v
rtl/kme_search_dispatch.v
rtl/kme_search_ctx_pred.v
rtl/kme_search_ctx_geom.v
rtl/kme_search_ctx.v
rtl/kme_search_issue.v
rtl/kme_search_query.v
rtl/kme_search_cur.v
rtl/kme_search_finish.v
rtl/kme_search.v
rtl/kme_pred_retire.v
rtl/kme_pred.v
rtl/kme_results_store.v
rtl/kme_results.v
rtl/kme_top.v
