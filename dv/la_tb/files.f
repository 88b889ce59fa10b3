+incdir+rtl/include
+incdir+dv/model
+incdir+dv/la_model
+incdir+dv/tb
-f rtl/kme_macros.f
-f rtl/kme_la.f
-f rtl/kme_la_sva.f
dv/tb/kme_tb_pkg.sv
dv/tb/kme_tb_ctl.sv
dv/tb/kme_tb_axil.sv
dv/tb/kme_tb_stream.sv
dv/tb/kme_tb_env.sv
dv/la_tb/kme_la_tb_pkg.sv
dv/la_tb/kme_la_tb_mem.sv
dv/la_tb/kme_la_tb_tests.sv
dv/la_tb/tb_la_top.sv
