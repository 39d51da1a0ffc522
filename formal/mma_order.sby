# Matrix-multiply-accumulate unit results: one result for every accepted
# micro-op, in acceptance order, none for any other, and one at least every
# sixth cycle while the result port stays ready. The prove task proves it by
# induction with the acceptance number of every micro-op held in the unit,
# at depth 8 so that the wait count needs no invariant of its own. The cover
# task shows the result FIFO full, a result taken while another micro-op is
# out, two micro-ops back to back and the longest wait.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16
timeout 290

[engines]
smtbmc yices

# The model is flattened and bit-blasted before the proof, so the dot-product
# lanes, the data rows and the clamp counts drop out of it, since no check
# reads them. Whole-word registers such as the FIFO entries would otherwise
# keep them.
[script]
prove: read_slang -D CWS_SIZE_LAYOUT -D CWS_MMA_PROOF_ORDER cws_pkg.sv cws_mma_pkg.sv cws_mma_accept.sv cws_mma_seq.sv cws_mma_dot.sv cws_mma_result.sv cws_mma_apb_regs.sv cws_mma.sv cws_mma_props.sv cws_mma_env_props.sv --top cws_mma_env_props
cover: read_slang -D CWS_SIZE_LAYOUT -D CWS_MMA_PROOF_ORDER -D CWS_MMA_PROOF_COVER cws_pkg.sv cws_mma_pkg.sv cws_mma_accept.sv cws_mma_seq.sv cws_mma_dot.sv cws_mma_result.sv cws_mma_apb_regs.sv cws_mma.sv cws_mma_props.sv cws_mma_env_props.sv --top cws_mma_env_props
prep -flatten -top cws_mma_env_props
techmap
opt_expr
opt_merge
opt_clean

[files]
rtl/cws_pkg.sv
rtl/mma/cws_mma_pkg.sv
rtl/mma/cws_mma_accept.sv
rtl/mma/cws_mma_seq.sv
rtl/mma/cws_mma_dot.sv
rtl/mma/cws_mma_result.sv
rtl/mma/cws_mma_apb_regs.sv
rtl/mma/cws_mma.sv
formal/cws_mma_props.sv
formal/cws_mma_env_props.sv
