rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
rtl/lsu/cws_lsu_skid.sv
rtl/lsu/cws_lsu_coalesce.sv
dv/unit/cws_unit_tb_pkg.sv
dv/unit/lsu_coalesce/tb_lsu_coalesce.sv
