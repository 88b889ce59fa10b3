+incdir+rtl/include
rtl/kme_ctu_walk.v
rtl/kme_job_ctrl.v
rtl/sva/kme_job_ctrl_sva.sv
dv/unit/job_ctrl/tb_job_ctrl.sv
