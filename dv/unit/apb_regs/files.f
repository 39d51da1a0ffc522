rtl/cws_pkg.sv
rtl/cws_apb_regs.sv
dv/unit/apb_regs/tb_apb_regs.sv
