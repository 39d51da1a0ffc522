rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
rtl/cws_sram_1rw.sv
rtl/lsu/cws_lsu_skid.sv
rtl/lsu/cws_lsu_agu.sv
rtl/lsu/cws_lsu_coalesce.sv
rtl/lsu/cws_lsu_shared.sv
rtl/lsu/cws_lsu_l1.sv
rtl/lsu/cws_lsu_memq.sv
rtl/lsu/cws_lsu_pmt.sv
rtl/lsu/cws_lsu_apb_regs.sv
rtl/lsu/cws_lsu.sv
