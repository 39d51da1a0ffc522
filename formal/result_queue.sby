# Writeback result queue: no result port waits past its bound, and no take
# overflows the queue
[options]
mode prove
timeout 240

[engines]
abc pdr

# Flattening before the proof lets the data paths drop out of the model,
# since no check reads them.
[script]
read_slang -D CWS_SIZE_PROOF cws_pkg.sv cws_writeback.sv cws_result_queue_props.sv --top cws_result_queue_props
prep -flatten -top cws_result_queue_props
opt_clean

[files]
rtl/cws_pkg.sv
rtl/cws_writeback.sv
formal/cws_result_queue_props.sv
