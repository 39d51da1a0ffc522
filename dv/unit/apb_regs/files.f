rtl/cws_pkg.sv
rtl/cws_apb_regs.sv
dv/unit/cws_unit_tb_pkg.sv
dv/unit/cws_unit_apb.sv
dv/unit/apb_regs/tb_apb_regs.sv
