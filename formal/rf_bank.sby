# Register-file bank: every read returns the latest earlier write of each
# lane of a tracked row
[options]
mode bmc
depth 11
timeout 240

[engines]
smtbmc bitwuzla

[script]
read_slang -D CWS_SIZE_PROOF cws_pkg.sv cws_sram_1rw.sv cws_rf_bank.sv cws_rf_bank_props.sv --top cws_rf_bank_props
prep -top cws_rf_bank_props

[files]
rtl/cws_pkg.sv
rtl/cws_sram_1rw.sv
rtl/cws_rf_bank.sv
formal/cws_rf_bank_props.sv
