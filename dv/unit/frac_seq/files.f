+incdir+rtl/include
rtl/kme_frac_seq_geom.v
rtl/kme_frac_seq_issue.v
rtl/kme_frac_seq.v
rtl/sva/kme_frac_seq_sva.sv
dv/formal/frac_window/frac_window_sva.sv
dv/formal/frac_seq_records/frac_seq_records_sva.sv
dv/unit/frac_seq/tb_frac_seq.sv
