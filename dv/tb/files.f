+incdir+dv/tb
dv/mma/cws_mma_ref_pkg.sv
dv/model/cws_ref_model.sv
dv/tb/cws_tb_pkg.sv
dv/tb/tb_top.sv
