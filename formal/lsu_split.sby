# Shared split: every accessing lane served exactly once, at most one word
# per bank in each access
[options]
mode prove
timeout 480

[engines]
abc pdr

[script]
read_slang -D CWS_SIZE_PROOF cws_pkg.sv cws_lsu_pkg.sv cws_sram_1rw.sv cws_lsu_shared.sv cws_lsu_split_sva_bind.sv cws_lsu_split_props.sv --top cws_lsu_split_props
prep -top cws_lsu_split_props

[files]
rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
rtl/cws_sram_1rw.sv
rtl/lsu/cws_lsu_shared.sv
formal/cws_lsu_split_sva_bind.sv
formal/cws_lsu_split_props.sv
