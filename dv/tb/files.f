+incdir+rtl/include
+incdir+dv/model
+incdir+dv/tb
-f rtl/kme_sim.f
dv/tb/kme_tb_pkg.sv
dv/tb/kme_tb_ctl.sv
dv/tb/kme_tb_axil.sv
dv/tb/kme_tb_axi_mem.sv
dv/tb/kme_tb_stream.sv
dv/tb/kme_tb_env.sv
dv/tb/kme_tb_tests.sv
dv/tb/kme_tb_cover.sv
dv/tb/tb_top.sv
