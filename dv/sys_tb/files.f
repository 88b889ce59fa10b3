+incdir+rtl/include
+incdir+dv/model
+incdir+dv/frac_model
+incdir+dv/tb
+incdir+dv/sys_tb

rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_128x64.v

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

rtl/sva/kme_cur_buf_sva.sv
rtl/sva/kme_fetch_band_sva.sv
rtl/sva/kme_fetch_sva.sv
rtl/sva/kme_job_ctrl_sva.sv
rtl/sva/kme_window_sva.sv
rtl/sva/kme_fetch_ar_sva.sv
rtl/sva/kme_fetch_cur_sva.sv
rtl/sva/kme_pred_sva.sv
rtl/sva/kme_regs_sva.sv
rtl/sva/kme_results_sva.sv
rtl/sva/kme_reuse_sva.sv
rtl/sva/kme_sad_array_sva.sv
rtl/sva/kme_search_ctu_sva.sv
rtl/sva/kme_search_dispatch_sva.sv
rtl/sva/kme_search_ctx_sva.sv
rtl/sva/kme_search_issue_sva.sv
rtl/sva/kme_search_sva.sv
rtl/sva/kme_results_store_sva.sv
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
dv/formal/frac_input_wait/frac_input_wait_sva.sv
dv/formal/frac_seq_records/frac_seq_records_sva.sv
dv/formal/frac_bi_pair/frac_bi_pair_sva.sv
dv/formal/frac_window/frac_window_sva.sv
dv/formal/frac_records/frac_records_sva.sv

dv/tb/kme_tb_pkg.sv
dv/tb/kme_tb_ctl.sv
dv/tb/kme_tb_axil.sv
dv/tb/kme_tb_axi_mem.sv
dv/tb/kme_tb_stream.sv
dv/tb/kme_tb_env.sv

dv/sys_tb/kme_sys_pkg.sv
dv/sys_tb/kme_sys_link.sv
dv/sys_tb/kme_sys_sink.sv
dv/sys_tb/kme_sys_tests.sv
dv/sys_tb/tb_system.sv
