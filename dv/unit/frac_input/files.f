+incdir+rtl/include
-f rtl/kme_macros.f
rtl/kme_ram_sp.v
rtl/kme_frac_input.v
rtl/sva/kme_frac_input_sva.sv
dv/formal/frac_input_fifo/frac_input_fifo_sva.sv
dv/formal/frac_input_wait/frac_input_wait_sva.sv
dv/unit/frac_input/tb_frac_input.sv
