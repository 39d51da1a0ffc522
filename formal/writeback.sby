# Dispatch, writeback and banks: write-buffer credits, one register-file
# write per cycle, every result written once
[options]
mode bmc
depth 11
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang -D CWS_SIZE_PROOF cws_pkg.sv cws_sram_1rw.sv cws_rf_bank.sv cws_dispatch.sv cws_writeback.sv cws_writeback_props.sv --top cws_writeback_props
prep -top cws_writeback_props

[files]
rtl/cws_pkg.sv
rtl/cws_sram_1rw.sv
rtl/cws_rf_bank.sv
rtl/cws_dispatch.sv
rtl/cws_writeback.sv
formal/cws_writeback_props.sv
