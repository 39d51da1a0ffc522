# A3 stall bound of the L1 with a memory side that answers in bounded time.
# The cover task shows the bound is reached.
[tasks]
bound
cover

[options]
bound: mode bmc
bound: depth 22
cover: mode cover
cover: depth 16
timeout 480

[engines]
bound: abc bmc3
cover: smtbmc yices

[script]
bound: read_slang -D CWS_SIZE_PROOF -D CWS_LSU_STALL_PROOF cws_pkg.sv cws_lsu_pkg.sv cws_sram_1rw.sv cws_lsu_l1.sv cws_lsu_memq.sv cws_lsu_split_sva_bind.sv cws_lsu_stall_props.sv --top cws_lsu_stall_props
cover: read_slang -D CWS_SIZE_PROOF -D CWS_LSU_STALL_PROOF -D CWS_PROOF_COVER cws_pkg.sv cws_lsu_pkg.sv cws_sram_1rw.sv cws_lsu_l1.sv cws_lsu_memq.sv cws_lsu_split_sva_bind.sv cws_lsu_stall_props.sv --top cws_lsu_stall_props
prep -top cws_lsu_stall_props

[files]
rtl/cws_pkg.sv
rtl/lsu/cws_lsu_pkg.sv
rtl/cws_sram_1rw.sv
rtl/lsu/cws_lsu_l1.sv
rtl/lsu/cws_lsu_memq.sv
formal/cws_lsu_split_sva_bind.sv
formal/cws_lsu_stall_props.sv
