+incdir+dv/tb
dv/model/cws_ref_model.sv
dv/tb/cws_tb_pkg.sv
dv/tb/tb_top.sv
