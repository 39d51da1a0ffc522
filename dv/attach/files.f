+incdir+dv/attach
+incdir+dv/lsu
dv/lsu/cws_lsu_ref_model.sv
dv/lsu/cws_lsu_tb_pkg.sv
