# Collectors, bank arbiter and dispatch: issued micro-ops dispatched once
[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang -D CWS_SIZE_PROOF cws_pkg.sv cws_collector.sv cws_bank_arbiter.sv cws_dispatch.sv cws_collector_props.sv --top cws_collector_props
prep -top cws_collector_props

[files]
rtl/cws_pkg.sv
rtl/cws_collector.sv
rtl/cws_bank_arbiter.sv
rtl/cws_dispatch.sv
formal/cws_collector_props.sv
