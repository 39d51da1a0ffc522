rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
rtl/cws_sram_1rw.sv
rtl/lsu/cws_lsu_shared.sv
dv/unit/cws_unit_tb_pkg.sv
dv/unit/lsu_shared/tb_lsu_shared.sv
