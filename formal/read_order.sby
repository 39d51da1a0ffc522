# Operand path from issue to writeback: every operand of a tracked warp and
# register is the latest earlier write of that warp in program order. The
# cover task shows that the inputs reach a full write buffer, its drain and
# a variable-latency result overtaken by a fixed one.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 15
cover: mode cover
cover: depth 22
timeout 900

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -D CWS_SIZE_PROOF cws_pkg.sv cws_sram_1rw.sv cws_uop_buffer.sv cws_scheduler.sv cws_scoreboard.sv cws_rf_bank.sv cws_bank_arbiter.sv cws_collector.sv cws_dispatch.sv cws_writeback.sv cws_read_order_props.sv --top cws_read_order_props
cover: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_COVER cws_pkg.sv cws_sram_1rw.sv cws_uop_buffer.sv cws_scheduler.sv cws_scoreboard.sv cws_rf_bank.sv cws_bank_arbiter.sv cws_collector.sv cws_dispatch.sv cws_writeback.sv cws_read_order_props.sv --top cws_read_order_props
prep -top cws_read_order_props

[files]
rtl/cws_pkg.sv
rtl/cws_sram_1rw.sv
rtl/cws_uop_buffer.sv
rtl/cws_scheduler.sv
rtl/cws_scoreboard.sv
rtl/cws_rf_bank.sv
rtl/cws_bank_arbiter.sv
rtl/cws_collector.sv
rtl/cws_dispatch.sv
rtl/cws_writeback.sv
formal/cws_read_order_props.sv
