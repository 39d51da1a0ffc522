rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
rtl/lsu/cws_lsu_apb_regs.sv
dv/unit/cws_unit_tb_pkg.sv
dv/unit/cws_unit_apb.sv
dv/unit/lsu_apb_regs/tb_lsu_apb_regs.sv
