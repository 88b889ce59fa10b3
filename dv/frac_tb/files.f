+incdir+rtl/include
+incdir+dv/model
+incdir+dv/frac_model
+incdir+dv/tb
-f rtl/kme_frac_sim.f
dv/tb/kme_tb_pkg.sv
dv/tb/kme_tb_ctl.sv
dv/tb/kme_tb_axil.sv
dv/tb/kme_tb_axi_mem.sv
dv/tb/kme_tb_stream.sv
dv/tb/kme_tb_env.sv
dv/frac_tb/kme_frac_tb_pkg.sv
dv/frac_tb/kme_frac_tb_source.sv
dv/frac_tb/kme_frac_tb_sink.sv
dv/frac_tb/kme_frac_tb_tests.sv
dv/frac_tb/kme_frac_tb_cover.sv
dv/frac_tb/tb_frac_top.sv
