rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
rtl/cws_sram_1rw.sv
rtl/lsu/cws_lsu_l1.sv
dv/unit/lsu_l1/cws_l1_ref_pkg.sv
dv/unit/cws_unit_tb_pkg.sv
dv/unit/lsu_l1/tb_lsu_l1.sv
