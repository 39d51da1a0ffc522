rtl/cws_pkg.sv
rtl/cws_sram_1rw.sv
rtl/cws_rf_bank.sv
dv/unit/cws_unit_tb_pkg.sv
dv/unit/rf_bank/tb_rf_bank.sv
