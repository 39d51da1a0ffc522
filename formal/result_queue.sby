# Writeback result queue: no result port waits past its bound and no take
# overflows the queue (fair, by induction), and every result is written once
# in queue order with its mask (order, bounded)
[tasks]
fair
order

[options]
fair: mode prove
order: mode bmc
order: depth 8
timeout 240

[engines]
fair: abc pdr
order: smtbmc bitwuzla

# Flattening before the proof lets the data paths drop out of the model,
# since no check reads them.
[script]
fair: read_slang -D CWS_SIZE_PROOF cws_pkg.sv cws_writeback.sv cws_result_queue_props.sv --top cws_result_queue_props
order: read_slang -D CWS_SIZE_PROOF -D CWS_RESULT_ORDER cws_pkg.sv cws_writeback.sv cws_result_queue_props.sv --top cws_result_queue_props
prep -flatten -top cws_result_queue_props
opt_clean

[files]
rtl/cws_pkg.sv
rtl/cws_writeback.sv
formal/cws_result_queue_props.sv
