rtl/cws_pkg.sv
rtl/cws_sram_1rw.sv
rtl/cws_div_stack.sv
dv/unit/cws_unit_tb_pkg.sv
dv/unit/div_stack/tb_div_stack.sv
