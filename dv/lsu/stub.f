rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
dv/lsu/cws_lsu_tb_stub.sv
