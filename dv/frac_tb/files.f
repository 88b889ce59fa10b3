+incdir+rtl/include
+incdir+dv/model
+incdir+dv/frac_model
+incdir+dv/tb
-f rtl/kme_frac_sim.f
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
dv/frac_tb/kme_frac_tb_pkg.sv
dv/frac_tb/kme_frac_tb_source.sv
dv/frac_tb/kme_frac_tb_sink.sv
dv/frac_tb/kme_frac_tb_tests.sv
dv/frac_tb/kme_frac_tb_cover.sv
dv/frac_tb/tb_frac_top.sv
