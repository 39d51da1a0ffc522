rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
rtl/lsu/cws_lsu_skid.sv
rtl/lsu/cws_lsu_agu.sv
dv/unit/cws_unit_tb_pkg.sv
dv/unit/lsu_agu/tb_lsu_agu.sv
