rtl/cws_pkg.sv
rtl/cws_sram_1rw.sv
rtl/cws_uop_buffer.sv
rtl/cws_warp_table.sv
rtl/cws_scheduler.sv
rtl/cws_scoreboard.sv
rtl/cws_apb_regs.sv
rtl/cws_rf_bank.sv
rtl/cws_bank_arbiter.sv
rtl/cws_collector.sv
rtl/cws_dispatch.sv
rtl/cws_writeback.sv
rtl/cws_div_stack.sv
rtl/cws_div_barrier_release.sv
rtl/cws_div_barrier_elect.sv
rtl/cws_div_barrier.sv
rtl/cws_top.sv
