# Dispatch, writeback and banks: write-buffer credits, one register-file
# write per cycle, every result written once
#
# Each task leaves one of the three variable-latency result ports idle, so
# every pair of them meets on the queue and the credits.
[tasks]
no_mma
no_lsu
no_sfu

[options]
mode bmc
depth 11
timeout 900

[engines]
smtbmc bitwuzla

[script]
no_mma: read_slang -D CWS_SIZE_PROOF -D CWS_WB_IDLE_MMA cws_pkg.sv cws_sram_1rw.sv cws_rf_bank.sv cws_dispatch.sv cws_writeback.sv cws_writeback_props.sv --top cws_writeback_props
no_lsu: read_slang -D CWS_SIZE_PROOF -D CWS_WB_IDLE_LSU cws_pkg.sv cws_sram_1rw.sv cws_rf_bank.sv cws_dispatch.sv cws_writeback.sv cws_writeback_props.sv --top cws_writeback_props
no_sfu: read_slang -D CWS_SIZE_PROOF -D CWS_WB_IDLE_SFU cws_pkg.sv cws_sram_1rw.sv cws_rf_bank.sv cws_dispatch.sv cws_writeback.sv cws_writeback_props.sv --top cws_writeback_props
prep -top cws_writeback_props

[files]
rtl/cws_pkg.sv
rtl/cws_sram_1rw.sv
rtl/cws_rf_bank.sv
rtl/cws_dispatch.sv
rtl/cws_writeback.sv
formal/cws_writeback_props.sv
