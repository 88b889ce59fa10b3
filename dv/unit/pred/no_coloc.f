+incdir+rtl/include
rtl/macros/fakeram7_256x32.v
rtl/kme_ram_sp.v
rtl/kme_pred_retire.v
rtl/kme_pred.v
rtl/sva/kme_pred_sva.sv
dv/unit/pred/tb_pred.sv
dv/unit/pred/tb_pred_no_coloc.sv
