# Load-store unit results: one result for every accepted micro-op and none
# for any other, proved by induction together with the completion FIFO's
# invariants. The cover task shows that the table fills and that the tracked
# micro-op's result is taken while another micro-op is in flight.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 13
timeout 540

[engines]
smtbmc yices

# Flattening before the proof lets the data paths drop out of the model,
# since no check reads them.
[script]
prove: read_slang -D CWS_SIZE_PROOF -D CWS_LSU_PROOF_RESULTS cws_pkg.sv cws_lsu_pkg.sv cws_sram_1rw.sv cws_lsu_skid.sv cws_lsu_agu.sv cws_lsu_coalesce.sv cws_lsu_shared.sv cws_lsu_l1.sv cws_lsu_memq.sv cws_lsu_pmt.sv cws_lsu_apb_regs.sv cws_lsu.sv cws_lsu_results_props.sv cws_lsu_env_props.sv --top cws_lsu_env_props
cover: read_slang -D CWS_SIZE_PROOF -D CWS_LSU_PROOF_RESULTS -D CWS_LSU_PROOF_COVER cws_pkg.sv cws_lsu_pkg.sv cws_sram_1rw.sv cws_lsu_skid.sv cws_lsu_agu.sv cws_lsu_coalesce.sv cws_lsu_shared.sv cws_lsu_l1.sv cws_lsu_memq.sv cws_lsu_pmt.sv cws_lsu_apb_regs.sv cws_lsu.sv cws_lsu_results_props.sv cws_lsu_env_props.sv --top cws_lsu_env_props
prep -flatten -top cws_lsu_env_props
opt_clean

[files]
rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
rtl/cws_sram_1rw.sv
rtl/lsu/cws_lsu_skid.sv
rtl/lsu/cws_lsu_agu.sv
rtl/lsu/cws_lsu_coalesce.sv
rtl/lsu/cws_lsu_shared.sv
rtl/lsu/cws_lsu_l1.sv
rtl/lsu/cws_lsu_memq.sv
rtl/lsu/cws_lsu_pmt.sv
rtl/lsu/cws_lsu_apb_regs.sv
rtl/lsu/cws_lsu.sv
formal/cws_lsu_results_props.sv
formal/cws_lsu_env_props.sv
