# Load-store unit MSHRs: every target served exactly once and in turn, an
# MSHR freed only after its last target, and one MSHR per line open to merges
#
# The prove task proves the properties by induction together with their
# strengthening invariants. The trace task checks them from reset to depth
# 11, with the check that each served target's lanes are still pending in
# the table, which is not part of the induction. A broken copy of the design
# ends there with a trace. The cover task shows that both MSHRs hold every
# target at once and that one is allocated again after serving them all.
[tasks]
prove
trace
cover

[options]
prove: mode prove
prove: depth 3
trace: mode bmc
trace: depth 11
cover: mode cover
cover: depth 13
timeout 540

[engines]
smtbmc yices

# Flattening before the proof lets the data paths drop out of the model,
# since no check reads them.
[script]
prove: read_slang -D CWS_SIZE_PROOF -D CWS_LSU_PROOF_MSHR cws_pkg.sv cws_lsu_pkg.sv cws_sram_1rw.sv cws_lsu_skid.sv cws_lsu_agu.sv cws_lsu_coalesce.sv cws_lsu_shared.sv cws_lsu_l1.sv cws_lsu_memq.sv cws_lsu_pmt.sv cws_lsu_apb_regs.sv cws_lsu.sv cws_lsu_mshr_props.sv cws_lsu_env_props.sv --top cws_lsu_env_props
trace: read_slang -D CWS_SIZE_PROOF -D CWS_LSU_PROOF_MSHR -D CWS_LSU_PROOF_PENDING cws_pkg.sv cws_lsu_pkg.sv cws_sram_1rw.sv cws_lsu_skid.sv cws_lsu_agu.sv cws_lsu_coalesce.sv cws_lsu_shared.sv cws_lsu_l1.sv cws_lsu_memq.sv cws_lsu_pmt.sv cws_lsu_apb_regs.sv cws_lsu.sv cws_lsu_mshr_props.sv cws_lsu_env_props.sv --top cws_lsu_env_props
cover: read_slang -D CWS_SIZE_PROOF -D CWS_LSU_PROOF_MSHR -D CWS_LSU_PROOF_COVER cws_pkg.sv cws_lsu_pkg.sv cws_sram_1rw.sv cws_lsu_skid.sv cws_lsu_agu.sv cws_lsu_coalesce.sv cws_lsu_shared.sv cws_lsu_l1.sv cws_lsu_memq.sv cws_lsu_pmt.sv cws_lsu_apb_regs.sv cws_lsu.sv cws_lsu_mshr_props.sv cws_lsu_env_props.sv --top cws_lsu_env_props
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
formal/cws_lsu_mshr_props.sv
formal/cws_lsu_env_props.sv
