+incdir+rtl/include
rtl/kme_ram_sp.v
rtl/kme_window.v
rtl/kme_cur_buf.v
rtl/kme_ctu_walk.v
rtl/kme_regs.v
rtl/kme_job_ctrl.v
rtl/kme_fetch.v
rtl/kme_sad_array.v
rtl/kme_reuse.v
rtl/kme_search.v
rtl/kme_results.v
rtl/kme_top.v
