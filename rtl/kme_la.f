+incdir+rtl/include
rtl/kme_la_regs_check.v
rtl/kme_la_regs_param.v
rtl/kme_la_regs.v
rtl/kme_ram_sp.v
rtl/kme_ctu_walk.v
rtl/kme_la_results.v
rtl/kme_la_write_low.v
rtl/kme_la_write_map.v
rtl/kme_la_write.v
rtl/kme_la_intra_pred.v
rtl/kme_la_intra.v
