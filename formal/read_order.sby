# Operand path from issue to writeback: every operand of a tracked warp and
# register is the latest earlier write of that warp in program order.
#
# The property is proved by induction together with its strengthening
# invariants. The induction step is split in three tasks (eligible and reads
# each prove one invariant, step proves all the others), and each task
# assumes every invariant for the cycle before (CWS_READ_ORDER_PART). The
# trace task adds nothing to the proof: it checks every invariant from reset
# in cycles 10 to 12 so that a broken copy of the design ends with a trace,
# which a failed induction step does not give. The cover task shows that the
# inputs reach a full write buffer, its drain and a variable-latency result
# overtaken by a fixed one.
[tasks]
step
eligible
reads
trace
cover

[options]
step: mode prove
eligible: mode prove
reads: mode prove
~trace: depth 1
trace: mode bmc
trace: depth 13
trace: skip 10
cover: mode cover
cover: depth 24
timeout 900

[engines]
step: smtbmc yices
eligible: smtbmc yices
reads: smtbmc bitwuzla
trace: smtbmc yices
cover: smtbmc yices

# Bit-blasting before the proof lets every data bit but bit 0 of each lane
# drop out of the model, since no check reads the others.
[script]
step: read_slang -D CWS_SIZE_PROOF -D CWS_READ_ORDER_PART=0 cws_pkg.sv cws_sram_1rw.sv cws_uop_buffer.sv cws_scheduler.sv cws_scoreboard.sv cws_rf_bank.sv cws_bank_arbiter.sv cws_collector.sv cws_dispatch.sv cws_writeback.sv cws_read_order_props.sv --top cws_read_order_props
eligible: read_slang -D CWS_SIZE_PROOF -D CWS_READ_ORDER_PART=1 cws_pkg.sv cws_sram_1rw.sv cws_uop_buffer.sv cws_scheduler.sv cws_scoreboard.sv cws_rf_bank.sv cws_bank_arbiter.sv cws_collector.sv cws_dispatch.sv cws_writeback.sv cws_read_order_props.sv --top cws_read_order_props
reads: read_slang -D CWS_SIZE_PROOF -D CWS_READ_ORDER_PART=2 cws_pkg.sv cws_sram_1rw.sv cws_uop_buffer.sv cws_scheduler.sv cws_scoreboard.sv cws_rf_bank.sv cws_bank_arbiter.sv cws_collector.sv cws_dispatch.sv cws_writeback.sv cws_read_order_props.sv --top cws_read_order_props
trace: read_slang -D CWS_SIZE_PROOF -D CWS_READ_ORDER_PART=3 cws_pkg.sv cws_sram_1rw.sv cws_uop_buffer.sv cws_scheduler.sv cws_scoreboard.sv cws_rf_bank.sv cws_bank_arbiter.sv cws_collector.sv cws_dispatch.sv cws_writeback.sv cws_read_order_props.sv --top cws_read_order_props
cover: read_slang -D CWS_SIZE_PROOF -D CWS_PROOF_COVER cws_pkg.sv cws_sram_1rw.sv cws_uop_buffer.sv cws_scheduler.sv cws_scoreboard.sv cws_rf_bank.sv cws_bank_arbiter.sv cws_collector.sv cws_dispatch.sv cws_writeback.sv cws_read_order_props.sv --top cws_read_order_props
prep -top cws_read_order_props
memory_map
opt -fast
techmap
opt_expr
opt_merge
opt_clean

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
