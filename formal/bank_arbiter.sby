# Bank arbiter: the registered compare against the present one, oldest
# first, and the urgent drain. The prove and cover tasks take the arbiter
# alone at the layout size, with requests and ages kept as the collectors
# keep them. Their covers show an urgent bank with two requesters, an issue
# beside another collector's grant on the same bank, and an issue while
# three collectors request one bank. The collector_cover task shows the
# first two with the real collectors at the proof size.
[tasks]
prove
cover
collector_cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8
collector_cover: mode cover
collector_cover: depth 8
timeout 240

[engines]
smtbmc yices

[script]
prove: read_slang -D CWS_SIZE_LAYOUT cws_pkg.sv cws_bank_arbiter.sv cws_bank_arbiter_props.sv --top cws_bank_arbiter_props
prove: prep -top cws_bank_arbiter_props
cover: read_slang -D CWS_SIZE_LAYOUT cws_pkg.sv cws_bank_arbiter.sv cws_bank_arbiter_props.sv --top cws_bank_arbiter_props
cover: prep -top cws_bank_arbiter_props
collector_cover: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_COVER cws_pkg.sv cws_collector.sv cws_bank_arbiter.sv cws_dispatch.sv cws_collector_props.sv --top cws_collector_props
collector_cover: prep -top cws_collector_props

[files]
rtl/cws_pkg.sv
rtl/cws_collector.sv
rtl/cws_bank_arbiter.sv
rtl/cws_dispatch.sv
formal/cws_bank_arbiter_props.sv
formal/cws_collector_props.sv
